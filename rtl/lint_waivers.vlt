`verilator_config

// The package holds the constants of every unit, and no single build reads them all.
lint_off -rule UNUSEDPARAM -file "*/fv_pkg.sv"

// The SRAM macro models come with the PDK and are read only for their ports.
lint_off -file "*/sg13g2_sram/verilog/*"

// The cluster engine package holds the constants of every unit of the engine, and the engine
// reads only the I2C target's part of the readout chip's configuration package.
lint_off -rule UNUSEDPARAM -file "*/fv_cluster_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/fv_config_pkg.sv"
