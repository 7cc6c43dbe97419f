[tasks]
pick_dirty
one_pick
axis_stable

[options]
mode prove

[engines]
abc pdr

[script]
pick_dirty: read_verilog -sv -formal -I . -DCHECK_PICK_DIRTY adm_ram_free.v adm_conflate.v adm_conflate_props.sv
one_pick: read_verilog -sv -formal -I . -DCHECK_ONE_PICK adm_ram_free.v adm_conflate.v adm_conflate_props.sv
axis_stable: read_verilog -sv -formal -I . -DCHECK_AXIS_STABLE adm_ram_free.v adm_conflate.v adm_conflate_props.sv
hierarchy -top adm_conflate_props
proc
flatten
cd adm_conflate_props
connect -set probe_b_fire dut.b_fire
connect -set probe_a_valid_reg dut.a_valid_reg
connect -set probe_a_group_reg dut.a_group_reg
connect -set probe_a_onehot_reg dut.a_onehot_reg
connect -set probe_pick_entry dut.pick_entry
connect -set probe_entry_onehot dut.entry_onehot
connect -set probe_dirty_reg dut.dirty_reg
cd
prep -top adm_conflate_props
setundef -anyseq
memory_map
opt_clean

[files]
../rtl/adm_defs.vh
../rtl/adm_entry_map.vh
../rtl/adm_conflate.v
adm_ram_free.v
adm_conflate_props.sv
