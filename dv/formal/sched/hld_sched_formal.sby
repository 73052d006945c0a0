# ============================================================================
# hld_sched_formal.sby : slot scheduler proofs
# ============================================================================

[tasks]
dispatch: bmc
dropped: bmc
account: bmc
modeoff: bmc
own
cover_main: cover
cover_gain: cover

[options]
bmc: mode bmc
bmc: depth 24
own: mode prove
cover: mode cover
cover_main: depth 30
cover_gain: depth 48

[engines]
bmc: smtbmc yices
own: abc pdr
cover: smtbmc yices

[script]
dispatch: read_slang -D HLD_SCHED_DISPATCH -f sched.f
dropped: read_slang -D HLD_SCHED_DROPPED -f sched.f
account: read_slang -D HLD_SCHED_ACCOUNT -f sched.f
modeoff: read_slang -D HLD_SCHED_MODE_OFF -f sched.f
own: read_slang -D HLD_SCHED_OWN -D HLD_SCHED_SLOT_LEN=12 -f sched.f
cover_main: read_slang -f sched.f
cover_gain: read_slang -D HLD_SCHED_GAIN_COVER -D HLD_SCHED_SLOT_LEN=12 -f sched.f
cutpoint -blackbox
prep -top hld_sched_formal

[file sched.f]
-I .
-D HLD_SLOT_LEN_MIN=8
--top hld_sched_formal
--blackboxed-module hld_eng_sched_release
--blackboxed-module hld_eng_sched_store
hld_sched_formal.sv
hld_eng_sched.v
hld_eng_sched_path.v
hld_eng_sched_release.v
hld_eng_sched_store.v
hld_ram_sp.v

[files]
rtl/include/hld_defs.vh
rtl/engine/hld_eng_sched.v
rtl/engine/hld_eng_sched_path.v
rtl/engine/hld_eng_sched_release.v
rtl/engine/hld_eng_sched_store.v
rtl/common/hld_ram_sp.v
dv/formal/sched/hld_sched_formal.sv
