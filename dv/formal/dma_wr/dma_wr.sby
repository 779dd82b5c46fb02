[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS --top kfec_dma_wr_formal -f ../../lists/kfec_dma.f kfec_dma_wr_formal.sv
prep -top kfec_dma_wr_formal

[files]
kfec_dma_wr_formal.sv
