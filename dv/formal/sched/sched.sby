[tasks]
prove
progress
cover

[options]
prove: mode prove
prove: depth 4
progress: mode prove
progress: depth 12
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
progress: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang --top fv_sched -G CheckProgress=0 lbv_pkg.sv lbv_ram_1r1w.sv lbv_sched.sv fv_sched.sv
progress: read_slang --top fv_sched -G CheckDeadline=0 lbv_pkg.sv lbv_ram_1r1w.sv lbv_sched.sv fv_sched.sv
cover: read_slang --top fv_sched lbv_pkg.sv lbv_ram_1r1w.sv lbv_sched.sv fv_sched.sv
prep -top fv_sched

[files]
../../../rtl/lbv_pkg.sv
../../../rtl/lbv_ram_1r1w.sv
../../../rtl/lbv_sched.sv
fv_sched.sv
