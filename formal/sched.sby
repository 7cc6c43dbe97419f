[tasks]
pending_kept
pending_exact
launch_bound
snapshot_bound
grant_spacing
no_loading_grant

[options]
mode prove

[engines]
abc pdr

[script]
pending_kept: read_slang -I . -D CHECK_PENDING_KEPT adm_sched.v adm_sched_calendar.v adm_sched_launcher.v adm_sched_props.sv
pending_exact: read_slang -I . -D CHECK_PENDING_EXACT adm_sched.v adm_sched_calendar.v adm_sched_launcher.v adm_sched_props.sv
launch_bound: read_slang -I . -D EQUAL_WEIGHTS -D NO_SPECULATION -D CHECK_LAUNCH_BOUND adm_sched.v adm_sched_calendar.v adm_sched_launcher.v adm_sched_props.sv
snapshot_bound: read_slang -I . -D EQUAL_WEIGHTS -D NO_SPECULATION -D CHECK_SNAPSHOT_BOUND adm_sched.v adm_sched_calendar.v adm_sched_launcher.v adm_sched_props.sv
grant_spacing: read_slang -I . -D CHECK_GRANT_SPACING adm_sched.v adm_sched_calendar.v adm_sched_launcher.v adm_sched_props.sv
no_loading_grant: read_slang -I . -D CHECK_NO_LOADING_GRANT adm_sched.v adm_sched_calendar.v adm_sched_launcher.v adm_sched_props.sv
prep -top adm_sched_props

[files]
../rtl/adm_defs.vh
../rtl/adm_sched.v
../rtl/adm_sched_calendar.v
../rtl/adm_sched_launcher.v
adm_sched_props.sv
