# M024 against the original builder lane in the package's small configuration. The harness
# holds reset in the first cycle, and the whole lane is one partition, because the changed
# reset value is only equivalent together with promote_done_q

[gold]
read_slang -D PSC_NUM_TILES=2 -D PSC_MAX_DISTANCE=3 -D PSC_MAX_LAYERS=4 --top psc_eqy_det_lane gold/psc_pkg.sv gold/psc_det_readout.sv gold/psc_det_row.sv gold/psc_det_seam.sv gold/psc_det_lane_form.sv gold/psc_det_lane.sv dv/mutants/psc_eqy_det_lane.sv
prep -flatten -top psc_eqy_det_lane
memory_map

[gate]
read_slang -D PSC_NUM_TILES=2 -D PSC_MAX_DISTANCE=3 -D PSC_MAX_LAYERS=4 --top psc_eqy_det_lane rtl/psc_pkg.sv rtl/psc_det_readout.sv rtl/psc_det_row.sv rtl/psc_det_seam.sv rtl/psc_det_lane_form.sv rtl/psc_det_lane.sv dv/mutants/psc_eqy_det_lane.sv
prep -flatten -top psc_eqy_det_lane
memory_map

[match *]
gold-nomatch u_lane*
gate-nomatch u_lane*
gold-nomatch started_q
gate-nomatch started_q

[collect *]
group *

[strategy sby]
use sby
depth 4
engine abc pdr
