[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS --top kfec_power_ctrl_formal -f ../../lists/kfec_power.f kfec_power_ctrl_formal.sv
prep -top kfec_power_ctrl_formal

[files]
kfec_power_ctrl_formal.sv
