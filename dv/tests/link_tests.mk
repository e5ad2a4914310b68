# Link receiver unit tests

LINK_TB_FILES := rtl/psc_link_rx.f dv/tb/psc_frontend_model.sv dv/tb/psc_link_rx_model.sv \
  dv/tb/psc_link_rx_tb_checker.sv dv/tb/tb_link_rx.sv

link_comma := ,
link_empty :=
link_space := $(link_empty) $(link_empty)
link_list = $(subst $(link_space),$(link_comma),$(strip $(1)))

# Directed cases, one seed
LINK_DIRECTED := crc_reference clean t1_slow_chip t1_fast_chip t1_no_requests t2_gap t2_gap_long \
  t2_gap_slow t2_stale t3_overtake t4_unsent t5_ring t6_header_good t6_header_bad t7_release \
  t8_full_queue t9_late_after_erase t10_stray_no_anchor reset_mid_packet reset_mid_traffic \
  reset_first_cycle ring_abort csr_minimum wrap16 window_first_beat patch_change

# Random cases, two seeds
LINK_RANDOM := corrupt lost replay_deadline duplicate reorder stray queue_full drift_fast \
  drift_slow replay_backpressure framing csr_values soak

# All cases of one kind run in one simulation, so each kind has one build
TESTS += link_directed
link_directed_TOP := tb_link_rx
link_directed_FILES := $(LINK_TB_FILES)
link_directed_ARGS := +test=$(call link_list,$(LINK_DIRECTED)) +stop_after_failed=1
link_directed_SEEDS := 1

TESTS += link_random
link_random_TOP := tb_link_rx
link_random_FILES := $(LINK_TB_FILES)
link_random_ARGS := +test=$(call link_list,$(LINK_RANDOM)) +stop_after_failed=1
link_random_SEEDS := 1 2

.PHONY: test-link
test-link: test-link_directed test-link_random
