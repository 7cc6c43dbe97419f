+incdir+rtl
rtl/adm_ram_1r1w.v
rtl/adm_ingress.v
rtl/adm_store.v
rtl/adm_sched_calendar.v
rtl/adm_sched_launcher.v
rtl/adm_sched.v
rtl/adm_net_launch.v
rtl/adm_net_tree.v
rtl/adm_net_outright_lane.v
rtl/adm_net_outright.v
rtl/adm_net_spread_lane.v
rtl/adm_net_spread.v
rtl/adm_qual.v
rtl/adm_conflate.v
rtl/adm_csr.v
rtl/adm_top.v
