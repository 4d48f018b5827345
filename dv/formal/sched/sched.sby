[tasks]
order
deadline
cover

[options]
order: mode bmc
order: depth 22
deadline: mode bmc
deadline: depth 14
cover: mode cover
cover: depth 30

[engines]
order: abc bmc3
deadline: abc bmc3
cover: smtbmc bitwuzla

[script]
order: read_slang --top fv_sched -G CheckDeadline=0 lbv_pkg.sv lbv_ram_1r1w.sv lbv_sched.sv fv_sched.sv
deadline: read_slang --top fv_sched lbv_pkg.sv lbv_ram_1r1w.sv lbv_sched.sv fv_sched.sv
cover: read_slang --top fv_sched lbv_pkg.sv lbv_ram_1r1w.sv lbv_sched.sv fv_sched.sv
prep -top fv_sched

[files]
../../../rtl/lbv_pkg.sv
../../../rtl/lbv_ram_1r1w.sv
../../../rtl/lbv_sched.sv
fv_sched.sv
