// Link receiver port checker

module psc_link_rx_tb_checker
  import psc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic syn_tvalid_i,
    input logic syn_tready_o,
    input logic [SYN_DATA_W-1:0] syn_tdata_i,
    input logic syn_tlast_i,
    input logic replay_tvalid_o,
    input logic replay_tready_i,
    input logic [REPLAY_W-1:0] replay_tdata_o,
    input logic csr_link_start_i,
    input round_t link_round_o,
    input logic link_round_tick_o,
    input logic link_running_o,
    input logic [NUM_TILES-1:0] link_store_write_valid_o,
    input logic [NUM_TILES-1:0][BANK_ADDR_W-1:0] link_store_write_addr_o,
    input logic [NUM_TILES-1:0][RING_SLOTS-1:0] link_build_valid_o,
    input logic [NUM_TILES-1:0][RING_SLOTS-1:0] link_build_erased_o,
    input logic link_health_pkt_good_o,
    input logic link_health_pkt_crc_o,
    input logic link_health_pkt_stray_o,
    input logic link_health_pkt_duplicate_o,
    input logic link_health_pkt_late_o,
    input logic link_health_replay_request_o,
    input logic link_health_replay_drop_o,
    input logic link_health_round_erased_o
);

  logic [4:0] verdicts;
  assign verdicts = {
    link_health_pkt_good_o,
    link_health_pkt_crc_o,
    link_health_pkt_stray_o,
    link_health_pkt_duplicate_o,
    link_health_pkt_late_o
  };

  // Ports closed until the sweep ends
  a_syn_closed_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done_i |-> !syn_tready_o)
  else $error("syn_tready_o high before init_done_i");

  a_replay_closed_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done_i |-> !replay_tvalid_o)
  else $error("replay_tvalid_o high before init_done_i");

  // Replay stream holds its word until the transfer
  a_replay_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   replay_tvalid_o && !replay_tready_i |=> replay_tvalid_o)
  else $error("replay_tvalid_o dropped before the transfer");

  a_replay_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   replay_tvalid_o && !replay_tready_i |=> $stable(
      replay_tdata_o
  ))
  else $error("replay_tdata_o changed before the transfer");

  // Known values on control outputs
  a_known_controls :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        syn_tready_o,
        replay_tvalid_o,
        link_round_tick_o,
        link_running_o,
        link_store_write_valid_o,
        verdicts,
        link_health_replay_request_o,
        link_health_replay_drop_o,
        link_health_round_erased_o
      }
  ))
  else $error("unknown value on a control output");

  a_known_round :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(link_round_o))
  else $error("unknown current round");

  a_known_replay_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_tvalid_o |-> !$isunknown(
      replay_tdata_o
  ))
  else $error("unknown replay word");

  // One verdict per cycle
  a_one_verdict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(verdicts))
  else $error("more than one verdict pulse in a cycle");

  // Valid and erased exclude each other
  for (genvar t = 0; t < NUM_TILES; t++) begin : g_tile
    a_valid_erased_disjoint :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (link_build_valid_o[t] & link_build_erased_o[t]) == '0)
    else $error("tile %0d slot both valid and erased", t);

    a_write_word_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     link_store_write_valid_o[t] |->
                     link_store_write_addr_o[t][BANK_ADDR_W-1] == RING_RAW
                     && int'(link_store_write_addr_o[t][ROW_WORD_W-1:0]) >= ROW_WORD_RAW_PAYLOAD
                     && int'(link_store_write_addr_o[t][ROW_WORD_W-1:0]) <= RAW_PAYLOAD_WORDS)
    else $error("tile %0d raw write outside words 1 to 12", t);
  end

  // Round moves only while the timer runs
  a_round_still_when_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !link_running_o && !csr_link_start_i |=> $stable(
      link_round_o
  ))
  else $error("current round moved while the timer is stopped");

  // Running is the registered start and sweep state
  a_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 link_running_o == $past(
      csr_link_start_i && init_done_i
  ))
  else $error("link_running_o is not the registered start and init state");

endmodule
