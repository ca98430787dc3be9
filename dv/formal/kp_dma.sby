[tasks]
drops
order
cover

[options]
drops: mode prove
drops: depth 4
order: mode prove
order: depth 4
cover: mode cover
cover: depth 23

[engines]
drops: smtbmc bitwuzla
order: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
drops: read_slang -D KP_DMA_DROP_TOTAL --top kp_dma_proof kp_dma_proof.sv kp_fifo.v kp_ram_1r1w.v kp_dma_counter.v kp_dma_accounting.v kp_dma_ring.v kp_dma.v
order: read_slang -D KP_DMA_ORDER --top kp_dma_proof kp_dma_proof.sv kp_fifo.v kp_ram_1r1w.v kp_dma_counter.v kp_dma_accounting.v kp_dma_ring.v kp_dma.v
cover: read_slang -D KP_DMA_COVER --top kp_dma_proof kp_dma_proof.sv kp_fifo.v kp_ram_1r1w.v kp_dma_counter.v kp_dma_accounting.v kp_dma_ring.v kp_dma.v
prep -top kp_dma_proof

[files]
kp_dma_proof.sv
../../rtl/kp_fifo.v
../../rtl/kp_ram_1r1w.v
../../rtl/kp_dma_counter.v
../../rtl/kp_dma_accounting.v
../../rtl/kp_dma_ring.v
../../rtl/kp_dma.v
../../rtl/kp_defs.vh
