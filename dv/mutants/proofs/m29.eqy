# Write-back mutant m29 equivalence

# The default of src_h_in stays in place only for the undefined SOURCE codes 6
# and 7, which never make source_ok true, so no frame is accepted and nothing
# latches it. The nets that carry the default before accept masks it are left
# unmatched, so that each of their partitions reaches back to accept.

[gold]
read_slang -D SYNTHESIS --ignore-assertions rtl/mdp_pkg.sv rtl/mdp_wb_pkg.sv rtl/mdp_wb_ctrl.sv --top mdp_wb_ctrl
prep -top mdp_wb_ctrl

[gate]
read_slang -D SYNTHESIS --ignore-assertions rtl/mdp_pkg.sv rtl/mdp_wb_pkg.sv build/eqy/m29/mdp_wb_ctrl.sv --top mdp_wb_ctrl
prep -top mdp_wb_ctrl

[match *]
gold-nomatch src_h_in
gate-nomatch src_h_in
gold-nomatch h_in
gate-nomatch h_in
gold-nomatch source_ok
gate-nomatch source_ok
gold-nomatch accept
gate-nomatch accept

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
