rtl/cnm_pkg.sv
rtl/cnm_tp_ctrl.sv
rtl/cnm_tp_obs.sv
dv/lbist/cnm_cc_model.sv
