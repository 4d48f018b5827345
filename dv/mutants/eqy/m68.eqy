[gold]
read_slang --top lbv_vnu_sweep rtl/lbv_pkg.sv gold/rtl/lbv_vnu_sweep.sv
prep -top lbv_vnu_sweep

[gate]
read_slang --top lbv_vnu_sweep rtl/lbv_pkg.sv rtl/lbv_vnu_sweep.sv
prep -top lbv_vnu_sweep

# The reset-cleared flops between last_s1 and its readers stay unmatched, so the
# partitions that read last_s2 carry them with their own resets. Cut as inputs, the
# valid and export flops could be 1 just after reset, when the two last_s1 differ.
[match *]
gold-nomatch last_s1,last_s2,valid_s1,valid_s2,export_s1,weigh_s2
gate-nomatch last_s1,last_s2,valid_s1,valid_s2,export_s1,weigh_s2

[collect *]
join *

[strategy induction]
use sby
engine smtbmc yices
depth 3
