[tasks]
lanes96 : prove
lanes96_wide : prove
lanes12 : prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 2

[engines]
smtbmc yices

[script]
lanes96: read_slang -D FORMAL -U SYNTHESIS --top kfec_ldpc_shift_formal -G LANES=96 -G WIDTH=1 -f ../../lists/kfec_ldpc_dec.f kfec_ldpc_shift_formal.sv
lanes96_wide: read_slang -D FORMAL -U SYNTHESIS --top kfec_ldpc_shift_formal -G LANES=96 -G WIDTH=8 -f ../../lists/kfec_ldpc_dec.f kfec_ldpc_shift_formal.sv
cover: read_slang -D FORMAL -U SYNTHESIS --top kfec_ldpc_shift_formal -G LANES=96 -G WIDTH=1 -f ../../lists/kfec_ldpc_dec.f kfec_ldpc_shift_formal.sv
lanes12: read_slang -D FORMAL -U SYNTHESIS --top kfec_ldpc_shift_formal -G LANES=12 -G WIDTH=2 -f ../../lists/kfec_ldpc_dec.f kfec_ldpc_shift_formal.sv
prep -top kfec_ldpc_shift_formal

[files]
kfec_ldpc_shift_formal.sv
