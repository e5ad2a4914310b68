// Detector builder
-F psc_common.f
psc_det_readout.sv
psc_det_row.sv
psc_det_share.sv
psc_det_seam.sv
psc_det_lane_form.sv
psc_det_lane.sv
psc_det_rebuild_form.sv
psc_det_rebuild.sv
psc_det_build.sv
psc_det_build_checker.sv
