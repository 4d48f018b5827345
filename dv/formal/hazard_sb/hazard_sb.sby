[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top fv_hazard_sb lbv_pkg.sv lbv_hazard_sb.sv fv_hazard_sb.sv
prep -top fv_hazard_sb

[files]
../../../rtl/lbv_pkg.sv
../../../rtl/lbv_hazard_sb.sv
fv_hazard_sb.sv
