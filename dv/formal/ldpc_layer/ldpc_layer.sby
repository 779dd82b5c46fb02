[tasks]
nb4_c4
nb5_c6_full
nb4_c6
cover

[options]
nb4_c4: mode bmc
nb4_c4: depth 30
nb5_c6_full: mode bmc
nb5_c6_full: depth 22
nb4_c6: mode bmc
nb4_c6: depth 22
cover: mode cover
cover: depth 20

[engines]
nb4_c4: abc bmc3
nb5_c6_full: abc bmc3
nb4_c6: abc bmc3
cover: smtbmc yices

[script]
nb4_c4: read_slang -D FORMAL -U SYNTHESIS --top kfec_ldpc_layer_formal -G NB=4 -G CIRCULANTS=4 -G WEIGHT=4 -G FIFO_DEPTH=4 -f ../../lists/kfec_ldpc_dec.f kfec_ldpc_layer_formal.sv
nb5_c6_full: read_slang -D FORMAL -U SYNTHESIS --top kfec_ldpc_layer_formal -G NB=5 -G CIRCULANTS=6 -G WEIGHT=3 -G FIFO_DEPTH=3 -f ../../lists/kfec_ldpc_dec.f kfec_ldpc_layer_formal.sv
nb4_c6: read_slang -D FORMAL -U SYNTHESIS --top kfec_ldpc_layer_formal -G NB=4 -G CIRCULANTS=6 -G WEIGHT=4 -G FIFO_DEPTH=8 -f ../../lists/kfec_ldpc_dec.f kfec_ldpc_layer_formal.sv
cover: read_slang -D FORMAL -U SYNTHESIS --top kfec_ldpc_layer_formal -G NB=5 -G CIRCULANTS=6 -G WEIGHT=3 -G FIFO_DEPTH=3 -f ../../lists/kfec_ldpc_dec.f kfec_ldpc_layer_formal.sv
prep -top kfec_ldpc_layer_formal

[files]
kfec_ldpc_layer_formal.sv
