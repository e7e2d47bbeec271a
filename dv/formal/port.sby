[tasks]
credits
snoops full
holds full

[options]
mode prove
credits: depth 8
snoops: depth 14
holds: depth 14
timeout 420

[engines]
smtbmc yices

[script]
credits: read_slang -I . --top iocb_formal_port iocb_formal_port.sv iocb_formal_env.sv iocb_formal_port_bind.sv iocb_fabric_port.v iocb_fabric_port_credits.v iocb_fabric_port_dispatch.v iocb_fabric_port_pending.v iocb_fabric_port_retry.v iocb_snoop_engine.v iocb_priority_picker.v iocb_onehot_encoder.v iocb_credit_checker.sv
full: read_slang -I . --top iocb_formal_port iocb_formal_port.sv iocb_formal_env.sv iocb_formal_port_bind.sv iocb_fabric_port.v iocb_fabric_port_credits.v iocb_fabric_port_dispatch.v iocb_fabric_port_pending.v iocb_fabric_port_retry.v iocb_snoop_engine.v iocb_priority_picker.v iocb_onehot_encoder.v iocb_snoop_count_checker.sv iocb_snoop_answer_checker.sv iocb_formal_helpers.sv iocb_formal_snoop_bind.sv
prep -top iocb_formal_port
# The holds task proves hold_once alone, without the commit time of held writes.
holds: flatten
holds: select -assert-min 1 c:*held_commits_in_time
holds: chformal -assume -remove c:*held_commits_in_time
holds: chformal -assert -remove c:* c:*hold_once %d
holds: select -assert-none c:*held_commits_in_time
holds: select -assert-min 1 c:*hold_once

[files]
../../rtl/include/iocb_defs.vh
../../rtl/iocb_fabric_port.v
../../rtl/iocb_fabric_port_credits.v
../../rtl/iocb_fabric_port_dispatch.v
../../rtl/iocb_fabric_port_pending.v
../../rtl/iocb_fabric_port_retry.v
../../rtl/iocb_snoop_engine.v
../../rtl/common/iocb_priority_picker.v
../../rtl/common/iocb_onehot_encoder.v
../assert/iocb_credit_checker.sv
../assert/iocb_snoop_count_checker.sv
../assert/iocb_snoop_answer_checker.sv
iocb_formal_port.sv
iocb_formal_port_bind.sv
iocb_formal_snoop_bind.sv
iocb_formal_helpers.sv
iocb_formal_env.sv
