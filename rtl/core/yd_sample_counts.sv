// Sample table counter banks

`include "yd_assert.svh"

module yd_sample_counts
  import yd_pkg::*;
(
    input logic clk_i,
    // The assertions sample the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic test_en_i,

    // Reports found in the table
    input logic          issue_hit_i,
    input yd_alloc_idx_t issue_entry_i,
    input yd_engine_e    issue_engine_i,
    input logic          confirm_hit_i,
    input yd_alloc_idx_t confirm_entry_i,
    input yd_engine_e    confirm_engine_i,

    // Demand entry a cycle ahead, then the demand itself
    input logic          lookup_valid_i,
    input yd_alloc_idx_t lookup_entry_i,
    input logic          demand_valid_i,
    input yd_alloc_idx_t demand_entry_i,
    input logic          alloc_i,
    input logic          entry_clear_i,

    // Restarts of entries that another table lost to a parity error
    input logic [YD_ALLOC_ENTRIES-1:0] state_lost_i,
    input logic                        restart_i,
    input yd_alloc_idx_t               restart_entry_i,

    // Counts of the demand's entry as they stand in its cycle
    output yd_count_t [YD_NUM_ENGINES-1:0] snap_issued_o,
    output yd_count_t [YD_NUM_ENGINES-1:0] snap_confirmed_o,

    // Count words that failed parity: a lane's entry, which the lane restarts
    // from its own increments, and the demand's snapshot
    output logic          [1:0] lane_lost_o,
    output yd_alloc_idx_t [1:0] lane_lost_entry_o,
    output logic                snap_lost_o,

    // Parity of the count words
    input  logic          par_inject_i,
    output logic          par_inject_taken_o,
    output yd_par_error_t par_error_o
);

  localparam yd_count_t CountMax = '1;

  typedef logic [YD_NUM_ENGINES-1:0] engine_vec_t;

  // Issued and confirmed of one engine, updated together
  typedef struct packed {
    yd_count_t issued;
    yd_count_t confirmed;
  } count_pair_t;

  // Every pair of one entry, one register file word
  typedef count_pair_t [YD_NUM_ENGINES-1:0] count_word_t;

  localparam int unsigned CountWordW = $bits(count_word_t);

  // One read-modify-write of an entry's counter word
  typedef struct packed {
    yd_alloc_idx_t entry;
    engine_vec_t   inc_issued;
    engine_vec_t   inc_confirmed;
  } lane_t;

  // Each lane writes its own bank, and each reader has a copy of both banks
  localparam int unsigned LaneIssue = 0;
  localparam int unsigned LaneConfirm = 1;
  localparam int unsigned NumLanes = 2;
  localparam int unsigned ReaderSnap = NumLanes;
  localparam int unsigned NumReaders = NumLanes + 1;

  // The proofs run on one clock, so they read each clock gate as an enable of
  // the flops behind it. The simulation and synthesis builds gate the clock.
`ifdef YD_ONE_CLOCK
  localparam bit GateByEnable = 1'b1;
`else
  localparam bit GateByEnable = 1'b0;
`endif

  // Bookkeeping. The register files are not reset, so every entry starts with
  // its clear pending and reads as zero until written.
  logic [YD_ALLOC_ENTRIES-1:0] clear_pending_q;
  logic [YD_ALLOC_ENTRIES-1:0] latest_bank_q;
  logic [NumLanes-1:0] forward_valid_q;
  yd_alloc_idx_t [NumLanes-1:0] forward_entry_q;
  count_word_t [NumLanes-1:0] forward_word_q;

  logic lanes_merge;
  logic [NumLanes-1:0] lane_valid;
  lane_t [NumLanes-1:0] lane;
  logic [NumLanes-1:0] lane_valid_q;
  lane_t [NumLanes-1:0] lane_q;

  logic [NumReaders-1:0] read_en;
  yd_alloc_idx_t [NumReaders-1:0] read_entry;
  count_word_t [NumReaders-1:0][NumLanes-1:0] read_word;
  logic [NumReaders-1:0][NumLanes-1:0] read_error;
  logic [NumReaders-1:0] view_lost;
  logic [NumLanes-1:0] write_inject;
  logic snap_from_lane;
  logic [YD_ALLOC_ENTRIES-1:0] restart_clear;
  yd_alloc_idx_t [NumReaders-1:0] view_entry;
  logic [NumReaders-1:0] view_bank;
  logic [NumReaders-1:0] view_forward;
  count_word_t [NumReaders-1:0] view_word;
  engine_vec_t [NumLanes-1:0] halve;
  count_word_t [NumLanes-1:0] result_word;
  logic [NumLanes-1:0] write_en;
  count_word_t snap_word;

  logic gate_open;
  logic [NumLanes-1:0] forward_clk;

  // Form the lanes. A confirmation of the entry the issue lane already
  // updates is merged into that lane, so the two lanes never write one entry
  // in one cycle and each written word is complete.
  always_comb begin
    lane = '0;
    lanes_merge = issue_hit_i && confirm_hit_i && confirm_entry_i == issue_entry_i;

    lane_valid[LaneIssue] = issue_hit_i;
    lane[LaneIssue].entry = issue_entry_i;
    lane[LaneIssue].inc_issued[issue_engine_i] = issue_hit_i;
    lane[LaneIssue].inc_confirmed[confirm_engine_i] = lanes_merge;

    lane_valid[LaneConfirm] = confirm_hit_i && !lanes_merge;
    lane[LaneConfirm].entry = confirm_entry_i;
    lane[LaneConfirm].inc_confirmed[confirm_engine_i] = confirm_hit_i && !lanes_merge;
  end

  // Open the gates in reset, so the flops behind them see clock edges while
  // reset is held
  assign gate_open = test_en_i || !rst_ni;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
    end else begin
      lane_valid_q <= lane_valid;
    end
  end

  // Load each lane's payload every cycle, because its valid comes from the
  // report's tag compare and is too late for a gate enable. Gate the
  // forwarded write on the lane's registered valid.
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    if (GateByEnable) begin : g_enable
      assign forward_clk[l] = clk_i;
    end else begin : g_gate
      yd_clock_gate u_forward_gate (
          .clk_i    (clk_i),
          .en_i     (write_en[l]),
          .test_en_i(gate_open),
          .clk_o    (forward_clk[l])
      );
    end

    lane_t         lane_payload_q;
    yd_alloc_idx_t written_entry_q;
    count_word_t   written_word_q;

    always_ff @(posedge clk_i) begin
      lane_payload_q <= lane[l];
    end

    always_ff @(posedge forward_clk[l]) begin
      if (!GateByEnable || write_en[l]) begin
        written_entry_q <= lane_q[l].entry;
        written_word_q  <= result_word[l];
      end
    end

    assign lane_q[l] = lane_payload_q;
    assign forward_entry_q[l] = written_entry_q;
    assign forward_word_q[l] = written_word_q;
  end

  // Launch the reads. The snapshot read uses the allocation lookup of cycle
  // n+1, so its word arrives with the demand.
  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      read_en[l] = lane_valid[l];
      read_entry[l] = lane[l].entry;
      view_entry[l] = lane_q[l].entry;
    end
    read_en[ReaderSnap] = lookup_valid_i;
    read_entry[ReaderSnap] = lookup_entry_i;
    view_entry[ReaderSnap] = demand_entry_i;
  end

  for (genvar reader = 0; reader < NumReaders; reader++) begin : gen_reader
    for (genvar bank = 0; bank < NumLanes; bank++) begin : gen_bank
      yd_ram_1r1w #(
          .DEPTH (YD_ALLOC_ENTRIES),
          .WIDTH (CountWordW),
          .PARITY(1'b1)
      ) u_counts (
          .clk_i      (clk_i),
          .rd_en_i    (read_en[reader]),
          .rd_addr_i  (read_entry[reader]),
          .rd_data_o  (read_word[reader][bank]),
          .rd_error_o (read_error[reader][bank]),
          .wr_en_i    (write_en[bank]),
          .wr_addr_i  (lane_q[bank].entry),
          .wr_data_i  (result_word[bank]),
          .wr_inject_i(write_inject[bank])
      );

      // Check that the last write reached every copy of its bank
      `YD_ASSERT(forward_matches_bank,
                 forward_valid_q[bank] |->
                 u_counts.mem_q[forward_entry_q[bank]][CountWordW-1:0] == forward_word_q[bank])
    end
  end

  // Take each reader's word from the bank holding the entry's latest write.
  // The read returns the word before last cycle's write, so that write is
  // forwarded, and a pending clear overrides both. A read word that fails
  // parity reads as zero. Only the latest bank's flag counts, because the
  // other bank's word is never used.
  always_comb begin
    for (int reader = 0; reader < NumReaders; reader++) begin
      view_bank[reader] = latest_bank_q[view_entry[reader]];
      view_forward[reader] = forward_valid_q[view_bank[reader]] &&
          forward_entry_q[view_bank[reader]] == view_entry[reader];
      view_lost[reader] = !clear_pending_q[view_entry[reader]] && !view_forward[reader] &&
          read_error[reader][view_bank[reader]];
      if (clear_pending_q[view_entry[reader]] || view_lost[reader]) begin
        view_word[reader] = '0;
      end else if (view_forward[reader]) begin
        view_word[reader] = forward_word_q[view_bank[reader]];
      end else begin
        view_word[reader] = read_word[reader][view_bank[reader]];
      end
    end
  end

  // Halve both counters of a pair ahead of an increment that would overflow
  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      write_en[l] = lane_valid_q[l];
      for (int engine = 0; engine < YD_NUM_ENGINES; engine++) begin
        halve[l][engine] =
            (lane_q[l].inc_issued[engine] && view_word[l][engine].issued == CountMax) ||
            (lane_q[l].inc_confirmed[engine] && view_word[l][engine].confirmed == CountMax);
        result_word[l][engine] = view_word[l][engine];
        if (halve[l][engine]) begin
          result_word[l][engine].issued = view_word[l][engine].issued >> 1;
          result_word[l][engine].confirmed = view_word[l][engine].confirmed >> 1;
        end
        result_word[l][engine].issued =
            result_word[l][engine].issued + yd_count_t'(lane_q[l].inc_issued[engine]);
        result_word[l][engine].confirmed =
            result_word[l][engine].confirmed + yd_count_t'(lane_q[l].inc_confirmed[engine]);
      end
    end
  end

  // Restart the entries lost to the allocation states and the queue
  always_comb begin
    restart_clear = state_lost_i;
    if (restart_i) begin
      restart_clear[restart_entry_i] = 1'b1;
    end
  end

  // Record the latest bank and the pending clears. A clear in the cycle of a
  // write to its entry wins, because that write holds increments from before
  // the clear.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_pending_q <= '1;
      latest_bank_q   <= '0;
      forward_valid_q <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        forward_valid_q[l] <= write_en[l];
        if (write_en[l]) begin
          clear_pending_q[lane_q[l].entry] <= 1'b0;
          latest_bank_q[lane_q[l].entry]   <= 1'(l);
        end
      end
      for (int entry = 0; entry < YD_ALLOC_ENTRIES; entry++) begin
        if (restart_clear[entry] || (entry_clear_i && demand_entry_i == yd_alloc_idx_t'(entry))) begin
          clear_pending_q[entry] <= 1'b1;
        end
      end
    end
  end

  // Take the snapshot as the entry stands at the start of the cycle, which
  // includes the lane write of this cycle
  always_comb begin
    snap_word = view_word[ReaderSnap];
    snap_from_lane = 1'b0;
    for (int l = 0; l < NumLanes; l++) begin
      if (write_en[l] && lane_q[l].entry == demand_entry_i) begin
        snap_word = result_word[l];
        snap_from_lane = 1'b1;
      end
    end
    if (alloc_i) begin
      snap_word = '0;
    end
    for (int engine = 0; engine < YD_NUM_ENGINES; engine++) begin
      snap_issued_o[engine] = snap_word[engine].issued;
      snap_confirmed_o[engine] = snap_word[engine].confirmed;
    end
  end

  // A lane whose word fails writes its own increments, which restarts the
  // counts. The snapshot's word is used only when no lane writes its entry
  // and no allocation clears it.
  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      lane_lost_o[l] = write_en[l] && view_lost[l];
      lane_lost_entry_o[l] = lane_q[l].entry;
    end
  end

  assign snap_lost_o = demand_valid_i && !alloc_i && !snap_from_lane && view_lost[ReaderSnap];

  // Report the first failing word of the cycle, the lanes ahead of the
  // snapshot. The lanes never write one entry together, so the reports of a
  // cycle name different words.
  always_comb begin
    par_error_o = '0;
    par_error_o.table_id = YD_PAR_SAMPLE_COUNTS;
    if (lane_lost_o[LaneIssue]) begin
      par_error_o.valid = 1'b1;
      par_error_o.index = YD_PAR_INDEX_W'(lane_q[LaneIssue].entry);
    end else if (lane_lost_o[LaneConfirm]) begin
      par_error_o.valid = 1'b1;
      par_error_o.index = YD_PAR_INDEX_W'(lane_q[LaneConfirm].entry);
    end else if (snap_lost_o) begin
      par_error_o.valid = 1'b1;
      par_error_o.index = YD_PAR_INDEX_W'(demand_entry_i);
    end
  end

  // Flip the parity of the next lane write, the issue lane's when both write,
  // in the three copies of its bank
  always_comb begin
    write_inject[LaneIssue] = par_inject_i && write_en[LaneIssue];
    write_inject[LaneConfirm] = par_inject_i && write_en[LaneConfirm] && !write_en[LaneIssue];
  end

  assign par_inject_taken_o = |write_inject;

`ifndef SYNTHESIS
  // Mirror the count words in flops, to check every register file read and
  // its forwarding against
  count_word_t [YD_ALLOC_ENTRIES-1:0] mirror_count_q;
  logic [NumReaders-1:0] view_used;
  logic [NumReaders-1:0] view_mirrored;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mirror_count_q <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        if (write_en[l]) begin
          mirror_count_q[lane_q[l].entry] <= result_word[l];
        end
      end
      if (entry_clear_i) begin
        mirror_count_q[demand_entry_i] <= '0;
      end
      for (int entry = 0; entry < YD_ALLOC_ENTRIES; entry++) begin
        if (restart_clear[entry]) begin
          mirror_count_q[entry] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int reader = 0; reader < NumReaders; reader++) begin
      view_used[reader] = (reader == ReaderSnap ? demand_valid_i : write_en[reader]) &&
          !view_lost[reader];
      view_mirrored[reader] = view_word[reader] == mirror_count_q[view_entry[reader]];
    end
  end

  // Follow the snapshot read from the lookup to the demand
  logic snap_read_valid_q;
  yd_alloc_idx_t snap_read_entry_q;

  always_ff @(posedge clk_i) begin
    snap_read_valid_q <= lookup_valid_i;
    snap_read_entry_q <= lookup_entry_i;
  end

  // Name the conditions the checks below refer to
  logic lanes_collide;
  logic [NumLanes-1:0] views_agree;
  logic [NumLanes-1:0][YD_NUM_ENGINES-1:0] halved_together;
  logic [NumLanes-1:0][YD_NUM_ENGINES-1:0] counted_up;
  logic [NumLanes-1:0] restarted;

  assign lanes_collide = write_en[LaneIssue] && write_en[LaneConfirm] &&
      lane_q[LaneIssue].entry == lane_q[LaneConfirm].entry;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      views_agree[l] = !(demand_valid_i && write_en[l] && lane_q[l].entry == demand_entry_i) ||
          view_lost[l] || view_lost[ReaderSnap] || view_word[l] == view_word[ReaderSnap];
      restarted[l] = 1'b1;
      for (int engine = 0; engine < YD_NUM_ENGINES; engine++) begin
        halved_together[l][engine] =
            result_word[l][engine].issued - yd_count_t'(lane_q[l].inc_issued[engine]) ==
            view_word[l][engine].issued >> 1 &&
            result_word[l][engine].confirmed - yd_count_t'(lane_q[l].inc_confirmed[engine]) ==
            view_word[l][engine].confirmed >> 1;
        counted_up[l][engine] = result_word[l][engine].issued >= view_word[l][engine].issued &&
            result_word[l][engine].confirmed >= view_word[l][engine].confirmed;
        if (result_word[l][engine].issued != yd_count_t'(lane_q[l].inc_issued[engine]) ||
            result_word[l][engine].confirmed != yd_count_t'(lane_q[l].inc_confirmed[engine])) begin
          restarted[l] = 1'b0;
        end
      end
    end
  end

  // Closed gates hold their flops
  logic [NumLanes-1:0] forward_open_q;
  count_word_t [NumLanes-1:0] forward_seen_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumLanes; l++) begin
      forward_open_q[l] <= write_en[l] || gate_open;
      forward_seen_q[l] <= forward_word_q[l];
    end
  end
`endif

  // Counter checks
  `YD_ASSERT_NEVER(lanes_same_entry, lanes_collide)
  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane_checks
    for (genvar engine = 0; engine < YD_NUM_ENGINES; engine++) begin : gen_engine_checks
      `YD_ASSERT(halve_both, write_en[l] && halve[l][engine] |-> halved_together[l][engine])
      `YD_ASSERT(count_no_wrap, write_en[l] && !halve[l][engine] |-> counted_up[l][engine])
    end
    `YD_ASSERT(clear_restarts, write_en[l] && clear_pending_q[lane_q[l].entry] |-> restarted[l])
    `YD_ASSERT_KNOWN(lane_result_known, write_en[l] ? result_word[l] : '0)
    `YD_ASSERT(view_matches_snapshot_copy, views_agree[l])
    `YD_ASSERT(write_ends_clear,
               write_en[l] && !(entry_clear_i && demand_entry_i == lane_q[l].entry)
                   && !restart_clear[lane_q[l].entry]
               |=> !clear_pending_q[$past(
                   lane_q[l].entry
               )] && latest_bank_q[$past(
                   lane_q[l].entry
               )] == 1'(l))
    `YD_ASSERT(forward_holds, !forward_open_q[l] |-> forward_word_q[l] == forward_seen_q[l])
  end
  `YD_ASSERT(clear_beats_write, entry_clear_i |=> clear_pending_q[$past(demand_entry_i)])
  `YD_ASSERT(restart_clears, |restart_clear |=> ($past(restart_clear) & ~clear_pending_q) == '0)
  for (genvar reader = 0; reader < NumReaders; reader++) begin : gen_reader_checks
    `YD_ASSERT(view_matches_mirror, view_used[reader] |-> view_mirrored[reader])
  end
  `YD_ASSERT(snapshot_read_follows,
             demand_valid_i |-> snap_read_valid_q && snap_read_entry_q == demand_entry_i)

  // Parity outcomes. A failing word never reaches a snapshot or a write.
  `YD_ASSERT(lost_lane_restarts, lane_lost_o[0] |-> restarted[0])
  `YD_ASSERT(lost_confirm_lane_restarts, lane_lost_o[1] |-> restarted[1])
  `YD_ASSERT(lost_snapshot_zero, snap_lost_o |-> snap_word == '0)
  `YD_ASSERT(report_with_loss, par_error_o.valid == (|lane_lost_o || snap_lost_o))
  `YD_ASSERT(taken_with_write, par_inject_taken_o |-> par_inject_i && |write_en)
  `YD_ASSERT_KNOWN(parity_known, {par_error_o.valid, par_inject_taken_o, lane_lost_o, snap_lost_o})

  // Coverage
  `YD_COVER(cover_lane_lost, |lane_lost_o)
  `YD_COVER(cover_snapshot_lost, snap_lost_o)
  `YD_COVER(
      cover_halve_two_increments,
      write_en[LaneIssue] && |(halve[LaneIssue] & lane_q[LaneIssue].inc_issued & lane_q[LaneIssue].inc_confirmed))
  `YD_COVER(
      cover_snapshot_takes_lane,
      demand_valid_i && !alloc_i && |(write_en &{lane_q[LaneConfirm].entry == demand_entry_i, lane_q[LaneIssue].entry == demand_entry_i}))
  `YD_COVER(cover_snapshot_forwarded,
            demand_valid_i && !alloc_i && view_forward[ReaderSnap] && !clear_pending_q[demand_entry_i])
  `YD_COVER(
      cover_lane_forwarded,
      write_en[LaneConfirm] && view_forward[LaneConfirm] && !clear_pending_q[lane_q[LaneConfirm].entry])
  `YD_COVER(cover_clear_meets_write,
            entry_clear_i && write_en[LaneIssue] && lane_q[LaneIssue].entry == demand_entry_i)

endmodule
