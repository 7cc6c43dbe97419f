[tasks]
pending_kept unit
pending_exact unit
grant_spacing unit
no_loading_grant unit
switch_ready unit
launch_bound_equal unit
snapshot_bound_equal unit
held_exact model
walk_rule walk
slot_bound model
wait_bound model
snapshot_bound model
slot_bound_w2 model
wait_bound_w2 model
snapshot_bound_w2 model
build_start builder
walk_fixed fixed
walk_slots_bounded bounded search
walk_cover cover search

[options]
~search: mode prove
walk_slots_bounded: mode bmc
walk_cover: mode cover
build_start: depth 3
walk_rule: depth 8
walk_fixed: depth 5
walk_slots_bounded: depth 32
walk_cover: depth 20

[engines]
unit: abc pdr
model: abc pdr
builder: smtbmc yices
walk: smtbmc yices
fixed: smtbmc bitwuzla
bounded: abc bmc3
cover: smtbmc bitwuzla

[script]
pending_kept: read_slang -I . -D CHECK_PENDING_KEPT adm_sched.v adm_sched_calendar.v adm_sched_launcher.v adm_sched_props.sv
pending_exact: read_slang -I . -D CHECK_PENDING_EXACT adm_sched.v adm_sched_calendar.v adm_sched_launcher.v adm_sched_props.sv
grant_spacing: read_slang -I . -D CHECK_GRANT_SPACING adm_sched.v adm_sched_calendar.v adm_sched_launcher.v adm_sched_props.sv
no_loading_grant: read_slang -I . -D CHECK_NO_LOADING_GRANT adm_sched.v adm_sched_calendar.v adm_sched_launcher.v adm_sched_props.sv
switch_ready: read_slang -I . -D CHECK_SWITCH_READY adm_sched.v adm_sched_calendar.v adm_sched_launcher.v adm_sched_props.sv
launch_bound_equal: read_slang -I . -D EQUAL_WEIGHTS -D NO_SPECULATION -D CHECK_LAUNCH_BOUND adm_sched.v adm_sched_calendar.v adm_sched_launcher.v adm_sched_props.sv
snapshot_bound_equal: read_slang -I . -D EQUAL_WEIGHTS -D NO_SPECULATION -D CHECK_SNAPSHOT_BOUND_EQUAL adm_sched.v adm_sched_calendar.v adm_sched_launcher.v adm_sched_props.sv
held_exact: read_slang -I . -D FREE_CALENDAR -D CHECK_HELD adm_sched.v adm_sched_calendar_free.v adm_sched_launcher.v adm_sched_props.sv
walk_rule: read_slang -I . -D FREE_CALENDAR -D WALK_ONLY -D CHECK_WALK_RULE adm_sched.v adm_sched_calendar_free.v adm_sched_launcher.v adm_sched_props.sv
slot_bound: read_slang -I . -D FREE_CALENDAR -D CHECK_SLOT_BOUND adm_sched.v adm_sched_calendar_free.v adm_sched_launcher.v adm_sched_props.sv
wait_bound: read_slang -I . -D FREE_CALENDAR -D CHECK_WAIT_BOUND adm_sched.v adm_sched_calendar_free.v adm_sched_launcher.v adm_sched_props.sv
snapshot_bound: read_slang -I . -D FREE_CALENDAR -D CHECK_SNAPSHOT_BOUND adm_sched.v adm_sched_calendar_free.v adm_sched_launcher.v adm_sched_props.sv
slot_bound_w2: read_slang -I . -D FREE_CALENDAR -D CHECK_SLOT_BOUND -G MAX_WEIGHT=2 adm_sched.v adm_sched_calendar_free.v adm_sched_launcher.v adm_sched_props.sv
wait_bound_w2: read_slang -I . -D FREE_CALENDAR -D CHECK_WAIT_BOUND -G MAX_WEIGHT=2 adm_sched.v adm_sched_calendar_free.v adm_sched_launcher.v adm_sched_props.sv
snapshot_bound_w2: read_slang -I . -D FREE_CALENDAR -D CHECK_SNAPSHOT_BOUND -G MAX_WEIGHT=2 adm_sched.v adm_sched_calendar_free.v adm_sched_launcher.v adm_sched_props.sv
walk_fixed: read_slang -I . -D CHECK_WALK_FIXED -D INDUCTION adm_sched_launcher.v adm_sched_walk_props.sv
walk_slots_bounded: read_slang -I . -D CHECK_WALK_SLOTS -D CALENDAR_ONCE adm_sched_launcher.v adm_sched_walk_props.sv
walk_cover: read_slang -I . -D CHECK_WALK_FIXED -D COVER_WALK -D CALENDAR_ONCE adm_sched_launcher.v adm_sched_walk_props.sv
build_start: read_slang -I . -D CHECK_BUILD_CONTROL adm_sched_calendar.v adm_sched_build_props.sv
unit: prep -top adm_sched_props
model: prep -top adm_sched_props
walk: prep -top adm_sched_props
builder: prep -top adm_sched_build_props
fixed: prep -top adm_sched_walk_props
bounded: prep -top adm_sched_walk_props
cover: prep -top adm_sched_walk_props

[files]
../rtl/adm_defs.vh
../rtl/adm_arrival.vh
../rtl/adm_sched.v
../rtl/adm_sched_calendar.v
../rtl/adm_sched_launcher.v
adm_sched_props.sv
adm_sched_calendar_free.v
adm_sched_build_props.sv
adm_sched_walk_props.sv
