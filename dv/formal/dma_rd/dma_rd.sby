[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS --top kfec_dma_rd_formal -f ../../lists/kfec_dma.f kfec_dma_rd_formal.sv
prep -top kfec_dma_rd_formal

[files]
kfec_dma_rd_formal.sv
