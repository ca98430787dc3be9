[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
prove: depth 8
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top kp_hist_proof kp_hist_proof.sv fakeram7_2048x39.v kp_ram_sp.v kp_hist_rmw.v kp_hist.v
prep -top kp_hist_proof

[files]
kp_hist_proof.sv
fakeram7_2048x39.v
../../rtl/kp_ram_sp.v
../../rtl/kp_hist_rmw.v
../../rtl/kp_hist.v
../../rtl/kp_defs.vh
