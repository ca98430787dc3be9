[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 20

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang --top kp_rob_proof kp_rob_proof.sv kp_fifo.v kp_ram_1r1w.v kp_rob_lowest.v kp_rob_admit.v kp_rob_latency.v kp_rob.v
prep -top kp_rob_proof

[files]
kp_rob_proof.sv
../../rtl/kp_fifo.v
../../rtl/kp_ram_1r1w.v
../../rtl/kp_rob_lowest.v
../../rtl/kp_rob_admit.v
../../rtl/kp_rob_latency.v
../../rtl/kp_rob.v
../../rtl/kp_defs.vh
