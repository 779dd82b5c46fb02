[tasks]
k40 : prove k40_table
k48 : prove k48_table
k64 : prove k64_table
k40_pair : prove k40_pair_table
k48_pair : prove k48_pair_table
k64_pair : prove k64_pair_table
cover : k64_table
cover_pair : k64_pair_table cover

[options]
prove: mode prove
prove: depth 3
k40_pair: depth 6
k48_pair: depth 6
k64_pair: depth 6
cover: mode cover
cover: depth 72
cover_pair: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
k40_table: read_slang -D FORMAL -U SYNTHESIS --top kfec_qpp_agen_formal -G K=40 -G F1=3 -G F2=10 -f ../../lists/kfec_turbo_dec.f kfec_qpp_agen_formal.sv
k48_table: read_slang -D FORMAL -U SYNTHESIS --top kfec_qpp_agen_formal -G K=48 -G F1=7 -G F2=12 -f ../../lists/kfec_turbo_dec.f kfec_qpp_agen_formal.sv
k64_table: read_slang -D FORMAL -U SYNTHESIS --top kfec_qpp_agen_formal -G K=64 -G F1=7 -G F2=16 -f ../../lists/kfec_turbo_dec.f kfec_qpp_agen_formal.sv
k40_pair_table: read_slang -D FORMAL -U SYNTHESIS --top kfec_qpp_pair_formal -G K=40 -G F1=3 -G F2=10 -f ../../lists/kfec_turbo_dec.f kfec_qpp_pair_formal.sv
k48_pair_table: read_slang -D FORMAL -U SYNTHESIS --top kfec_qpp_pair_formal -G K=48 -G F1=7 -G F2=12 -f ../../lists/kfec_turbo_dec.f kfec_qpp_pair_formal.sv
k64_pair_table: read_slang -D FORMAL -U SYNTHESIS --top kfec_qpp_pair_formal -G K=64 -G F1=7 -G F2=16 -f ../../lists/kfec_turbo_dec.f kfec_qpp_pair_formal.sv
k64_table: prep -top kfec_qpp_agen_formal
k40_table: prep -top kfec_qpp_agen_formal
k48_table: prep -top kfec_qpp_agen_formal
k40_pair_table: prep -top kfec_qpp_pair_formal
k48_pair_table: prep -top kfec_qpp_pair_formal
k64_pair_table: prep -top kfec_qpp_pair_formal

[files]
kfec_qpp_agen_formal.sv
kfec_qpp_pair_formal.sv
