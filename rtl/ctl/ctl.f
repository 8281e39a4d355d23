rtl/ctl/mh_ctl_pkg.sv
rtl/ctl/mh_ctl_fetch.sv
rtl/ctl/mh_ctl_admit.sv
rtl/ctl/mh_ctl_ready.sv
rtl/ctl/mh_ctl_finish.sv
rtl/ctl/mh_ctl_cpl.sv
rtl/ctl/mh_ctl_enc.sv
rtl/ctl/mh_ctl.sv
