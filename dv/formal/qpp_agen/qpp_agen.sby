[tasks]
k40 : prove k40_table
k48 : prove k48_table
k64 : prove k64_table
cover : k64_table

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 72

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
k40_table: read_slang -D FORMAL -U SYNTHESIS --top kfec_qpp_agen_formal -G K=40 -G F1=3 -G F2=10 -f ../../lists/kfec_turbo_dec.f kfec_qpp_agen_formal.sv
k48_table: read_slang -D FORMAL -U SYNTHESIS --top kfec_qpp_agen_formal -G K=48 -G F1=7 -G F2=12 -f ../../lists/kfec_turbo_dec.f kfec_qpp_agen_formal.sv
k64_table: read_slang -D FORMAL -U SYNTHESIS --top kfec_qpp_agen_formal -G K=64 -G F1=7 -G F2=16 -f ../../lists/kfec_turbo_dec.f kfec_qpp_agen_formal.sv
prep -top kfec_qpp_agen_formal

[files]
kfec_qpp_agen_formal.sv
