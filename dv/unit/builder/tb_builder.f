rtl/fv_pkg.sv
rtl/common/fv_tmr_reg.sv
rtl/common/fv_run_flag.sv
rtl/common/fv_ram_flop.sv
rtl/common/fv_secded_enc.sv
rtl/common/fv_secded_dec.sv
rtl/builder/fv_crc16.sv
rtl/builder/fv_event_fifo.sv
rtl/builder/fv_event_reader.sv
rtl/builder/fv_framer.sv
rtl/builder/fv_event_builder.sv
dv/formal/credits/fv_event_fifo_sva.sv
dv/unit/builder/tb_builder.sv
