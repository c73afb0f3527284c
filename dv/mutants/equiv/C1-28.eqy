# The divider with one more entry in its array of next-stage values, which nothing reads. The
# array's name is hidden in both designs, because its bits take other positions in the longer one.
[gold]
read_slang @ROOT@/rtl/fv_pkg.sv @ROOT@/rtl/cluster/fv_cluster_pkg.sv @GOLD@ --top fv_bin_divider
prep -top fv_bin_divider
rename -hide w:stage_nxt*

[gate]
read_slang @ROOT@/rtl/fv_pkg.sv @ROOT@/rtl/cluster/fv_cluster_pkg.sv @GATE@ --top fv_bin_divider
prep -top fv_bin_divider
rename -hide w:stage_nxt*

[strategy sby]
use sby
depth 2
engine smtbmc yices
