[tasks]
lanes96
lanes96_wide
lanes12

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
lanes96: read_slang -D FORMAL -U SYNTHESIS --top kfec_ldpc_shift_formal -G LANES=96 -G WIDTH=1 -f ../../lists/kfec_ldpc_dec.f kfec_ldpc_shift_formal.sv
lanes96_wide: read_slang -D FORMAL -U SYNTHESIS --top kfec_ldpc_shift_formal -G LANES=96 -G WIDTH=8 -f ../../lists/kfec_ldpc_dec.f kfec_ldpc_shift_formal.sv
lanes12: read_slang -D FORMAL -U SYNTHESIS --top kfec_ldpc_shift_formal -G LANES=12 -G WIDTH=2 -f ../../lists/kfec_ldpc_dec.f kfec_ldpc_shift_formal.sv
prep -top kfec_ldpc_shift_formal

[files]
kfec_ldpc_shift_formal.sv
