[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -U SYNTHESIS --top kfec_rate_recovery_formal -f ../../lists/kfec_rx.f kfec_rate_recovery_formal.sv
cover: read_slang -D FORMAL -D COVER -U SYNTHESIS --top kfec_rate_recovery_formal -f ../../lists/kfec_rx.f kfec_rate_recovery_formal.sv
prep -top kfec_rate_recovery_formal
cutpoint w:u_loader.walk_done w:u_loader.gather_done w:u_loader.gather_done_err w:u_loader.gth_cmd_ready
opt_clean

[files]
kfec_rate_recovery_formal.sv
