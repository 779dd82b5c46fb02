[tasks]
bmc
cover

[options]
multiclock on
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 44

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -U SYNTHESIS --top kfec_queue_sched_formal -f ../../lists/kfec_plat.f kfec_formal_pkg.sv kfec_queue_sched_formal.sv
prep -top kfec_queue_sched_formal

[files]
../kfec_formal_pkg.sv
kfec_queue_sched_formal.sv
