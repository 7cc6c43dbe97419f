[tasks]
credits pipeline induction
delivery pipeline induction
fifo_order pipeline induction
ownership slots induction
slot_forwarding slots induction
leg_forwarding legs induction
stages whole step
reservation_step whole step
stages_one_group whole step
reservations_one_group whole step
reservations whole search
limit whole search

[options]
induction: mode prove
induction: depth 8
step: mode prove
step: depth 1
search: mode bmc
reservations: depth 8
limit: depth 8

[engines]
induction: smtbmc bitwuzla
step: smtbmc bitwuzla
search: abc bmc3

[script]
credits: read_slang -I . -D CHECK_CREDITS adm_ram_1r1w.v adm_risk_ram.v adm_risk_sync.v adm_risk_fifo.v adm_risk_intake.v adm_risk_slots_free.v adm_risk_exposure_free.v adm_risk_check.v adm_risk_egress.v adm_risk_csr_free.v adm_risk_ref_free.v adm_risk_top.v adm_risk_fifo_props.sv adm_risk_props.sv --top adm_risk_props
delivery: read_slang -I . -D CHECK_DELIVERY adm_ram_1r1w.v adm_risk_ram.v adm_risk_sync.v adm_risk_fifo.v adm_risk_intake.v adm_risk_slots_free.v adm_risk_exposure_free.v adm_risk_check.v adm_risk_egress.v adm_risk_csr_free.v adm_risk_ref_free.v adm_risk_top.v adm_risk_fifo_props.sv adm_risk_props.sv --top adm_risk_props
fifo_order: read_slang -I . -D CHECK_CREDITS -D CHECK_FIFO_ORDER adm_ram_1r1w.v adm_risk_ram.v adm_risk_sync.v adm_risk_fifo.v adm_risk_intake.v adm_risk_slots_free.v adm_risk_exposure_free.v adm_risk_check.v adm_risk_egress.v adm_risk_csr_free.v adm_risk_ref_free.v adm_risk_top.v adm_risk_fifo_props.sv adm_risk_props.sv --top adm_risk_props
ownership: read_slang -I . -D SLOT_TABLE -D RECORD_INVARIANTS -D CHECK_OWNERSHIP adm_ram_1r1w.v adm_risk_ram.v adm_risk_sync.v adm_risk_fifo.v adm_risk_intake.v adm_risk_slots.v adm_risk_exposure_free.v adm_risk_check.v adm_risk_egress.v adm_risk_csr_free.v adm_risk_ref_free.v adm_risk_top.v adm_risk_fifo_props.sv adm_risk_props.sv --top adm_risk_props
slot_forwarding: read_slang -I . -D SLOT_TABLE -D RECORD_INVARIANTS -D PIPE_LINKS -D CHECK_SLOT_FORWARDING adm_ram_1r1w.v adm_risk_ram.v adm_risk_sync.v adm_risk_fifo.v adm_risk_intake.v adm_risk_slots.v adm_risk_exposure_free.v adm_risk_check.v adm_risk_egress.v adm_risk_csr_free.v adm_risk_ref_free.v adm_risk_top.v adm_risk_fifo_props.sv adm_risk_props.sv --top adm_risk_props
leg_forwarding: read_slang -I . -D EXPOSURE_TABLE -D PIPE_LINKS -D CHECK_LEG_FORWARDING adm_ram_1r1w.v adm_risk_ram.v adm_risk_sync.v adm_risk_fifo.v adm_risk_intake.v adm_risk_slots_free.v adm_risk_exposure.v adm_risk_check.v adm_risk_egress.v adm_risk_csr_free.v adm_risk_ref_free.v adm_risk_top.v adm_risk_fifo_props.sv adm_risk_props.sv --top adm_risk_props
stages: read_slang -I . -D SLOT_TABLE -D EXPOSURE_TABLE -D RECORD_INVARIANTS -D STAGE_INVARIANTS adm_ram_1r1w.v adm_risk_ram.v adm_risk_sync.v adm_risk_fifo.v adm_risk_intake.v adm_risk_slots.v adm_risk_exposure.v adm_risk_check.v adm_risk_egress.v adm_risk_csr_free.v adm_risk_ref_free.v adm_risk_top.v adm_risk_fifo_props.sv adm_risk_props.sv --top adm_risk_props
reservation_step: read_slang -I . -D SLOT_TABLE -D EXPOSURE_TABLE -D RECORD_INVARIANTS -D STAGE_INVARIANTS -D ASSUME_STAGES -D RESERVATION_STEP -D RESERVATION_LEGS adm_ram_1r1w.v adm_risk_ram.v adm_risk_sync.v adm_risk_fifo.v adm_risk_intake.v adm_risk_slots.v adm_risk_exposure.v adm_risk_check.v adm_risk_egress.v adm_risk_csr_free.v adm_risk_ref_free.v adm_risk_top.v adm_risk_fifo_props.sv adm_risk_props.sv --top adm_risk_props
stages_one_group: read_slang -I . -D SLOT_TABLE -D EXPOSURE_TABLE -D RECORD_INVARIANTS -D STAGE_INVARIANTS adm_ram_1r1w.v adm_risk_ram.v adm_risk_sync.v adm_risk_fifo.v adm_risk_intake.v adm_risk_slots.v adm_risk_exposure.v adm_risk_check.v adm_risk_egress.v adm_risk_csr_free.v adm_risk_ref_free.v adm_risk_top.v adm_risk_fifo_props.sv adm_risk_props.sv --top adm_risk_props -G GROUPS=1 -G SLOTS=4
reservations_one_group: read_slang -I . -D SLOT_TABLE -D EXPOSURE_TABLE -D RECORD_INVARIANTS -D STAGE_INVARIANTS -D ASSUME_STAGES -D RESERVATION_STEP -D RESERVATION_LEGS -D CHECK_RESERVATIONS adm_ram_1r1w.v adm_risk_ram.v adm_risk_sync.v adm_risk_fifo.v adm_risk_intake.v adm_risk_slots.v adm_risk_exposure.v adm_risk_check.v adm_risk_egress.v adm_risk_csr_free.v adm_risk_ref_free.v adm_risk_top.v adm_risk_fifo_props.sv adm_risk_props.sv --top adm_risk_props -G GROUPS=1 -G SLOTS=4
reservations: read_slang -I . -D SLOT_TABLE -D EXPOSURE_TABLE -D CHECK_RESERVATIONS adm_ram_1r1w.v adm_risk_ram.v adm_risk_sync.v adm_risk_fifo.v adm_risk_intake.v adm_risk_slots.v adm_risk_exposure.v adm_risk_check.v adm_risk_egress.v adm_risk_csr_free.v adm_risk_ref_free.v adm_risk_top.v adm_risk_fifo_props.sv adm_risk_props.sv --top adm_risk_props
limit: read_slang -I . -D SLOT_TABLE -D EXPOSURE_TABLE -D CHECK_LIMIT adm_ram_1r1w.v adm_risk_ram.v adm_risk_sync.v adm_risk_fifo.v adm_risk_intake.v adm_risk_slots.v adm_risk_exposure.v adm_risk_check.v adm_risk_egress.v adm_risk_csr_free.v adm_risk_ref_free.v adm_risk_top.v adm_risk_fifo_props.sv adm_risk_props.sv --top adm_risk_props
prep -top adm_risk_props
memory_map
opt_clean
flatten
stages: cutpoint w:dut.u_exposure.position_ok
reservation_step: cutpoint w:dut.u_exposure.position_ok
stages_one_group: cutpoint w:dut.u_exposure.position_ok
reservations_one_group: cutpoint w:dut.u_exposure.position_ok
reservations: cutpoint w:dut.u_exposure.position_ok
step: cutpoint w:dut.u_check.token_ok w:dut.u_check.collar_fail w:dut.u_check.no_reference
step: cutpoint w:dut.u_intake.order_room w:dut.u_intake.exec_room
splitcells
opt_clean

[files]
../rtl/adm_risk_defs.vh
../rtl/adm_defs.vh
../rtl/adm_entry_map.vh
../rtl/adm_ram_1r1w.v
../rtl/adm_risk_ram.v
../rtl/adm_risk_sync.v
../rtl/adm_risk_fifo.v
../rtl/adm_risk_intake.v
../rtl/adm_risk_slots.v
../rtl/adm_risk_exposure.v
../rtl/adm_risk_check.v
../rtl/adm_risk_egress.v
../rtl/adm_risk_top.v
adm_risk_slots_free.v
adm_risk_exposure_free.v
adm_risk_csr_free.v
adm_risk_ref_free.v
adm_risk_fifo_props.sv
adm_risk_props.sv
