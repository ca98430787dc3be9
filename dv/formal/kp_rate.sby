[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang --top kp_rate_proof kp_rate_proof.sv kp_rate_counter.v kp_rate.v
prep -top kp_rate_proof

[files]
kp_rate_proof.sv
../../rtl/kp_rate_counter.v
../../rtl/kp_rate.v
../../rtl/kp_defs.vh
