rtl/chb_pkg.sv
rtl/chb_acq_pkg.sv
rtl/chb_det_pkg.sv
rtl/common/chb_ram_sp.sv
rtl/chb_det_add.sv
rtl/chb_det_power.sv
rtl/chb_det_accum.sv
rtl/chb_det_peak.sv
rtl/chb_det_thresh.sv
rtl/chb_det_hand.sv
rtl/chb_det.sv
