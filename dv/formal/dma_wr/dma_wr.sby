[tasks]
bursts : bmc
routes : bmc
cover

[options]
bmc: mode bmc
bursts: depth 15
routes: depth 12
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
bursts: read_slang -D FORMAL -D BURSTS -U SYNTHESIS --top kfec_dma_wr_formal -f ../../lists/kfec_dma.f kfec_dma_wr_formal.sv
routes: read_slang -D FORMAL -D ROUTES -U SYNTHESIS --top kfec_dma_wr_formal -f ../../lists/kfec_dma.f kfec_dma_wr_formal.sv
cover: read_slang -D FORMAL -U SYNTHESIS --top kfec_dma_wr_formal -f ../../lists/kfec_dma.f kfec_dma_wr_formal.sv
prep -top kfec_dma_wr_formal

[files]
kfec_dma_wr_formal.sv
