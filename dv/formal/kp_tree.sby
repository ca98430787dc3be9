[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top kp_tree_proof kp_tree_proof.sv fakeregfile_128x64.v kp_ram_1r1w.v kp_mul32x16.v kp_tree_eval.v
prep -top kp_tree_proof

[files]
kp_tree_proof.sv
kp_tree_walk.svh
fakeregfile_128x64.v
../../rtl/kp_ram_1r1w.v
../../rtl/kp_mul32x16.v
../../rtl/kp_tree_eval.v
../../rtl/kp_defs.vh
