[gold]
read_verilog -sv -I gold/rtl gold/rtl/adm_sched_calendar.v
prep -top adm_sched_calendar

[gate]
read_verilog -sv -I gate/rtl gate/rtl/adm_sched_calendar.v
prep -top adm_sched_calendar

# The mutated reset value and its valid bit stay inside one partition
[match *]
gold-nomatch winner_group_reg
gold-nomatch winner_valid_reg

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
depth 4
engine abc pdr
