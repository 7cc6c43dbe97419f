[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -formal -I rtl rtl/adm_net_launch.v row_range.sv
prep -top adm_row_range

[files]
rtl
row_range.sv
