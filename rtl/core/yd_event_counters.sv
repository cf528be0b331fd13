// Yardarm-PF event counters

`include "yd_assert.svh"

module yd_event_counters
  import yd_pkg::*;
  import yd_reg_pkg::*;
(
    input  logic                                   clk_i,
    // The assertions sample the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                   test_en_i,
    input  yd_events_t                             events_i,
    input  logic                                   read_i,
    input  logic                                   clear_i,
    input  logic          [YD_COUNTER_INDEX_W-1:0] index_i,
    input  logic                                   hi_i,
    output yd_reg_data_t                           image_o,
    output logic                                   read_error_o,
    input  logic                                   par_inject_i,
    output logic                                   par_inject_taken_o,
    output yd_par_error_t                          par_error_o
);

  // Counter storage. The sweep reads one word in every cycle in which no
  // counter read takes the read port, and counter reads start at least four
  // cycles apart, so it visits every word within 2 x 32 cycles. A write that
  // meets a read of its own word is held one cycle, so a pre-counter is
  // emptied at least once in SweepPeriod cycles.
  localparam int unsigned RamDepth = 64;
  localparam int unsigned RamWidth = YD_COUNTER_W;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned SweepPeriod = 2 * YD_COUNTER_NUM + 1;
  localparam int unsigned SweepAgeW = $clog2(SweepPeriod + 1);
  localparam int unsigned StepW = YD_PAGE_CUT_W;
  localparam int unsigned PreCountW = $clog2(SweepPeriod * YD_PAGE_CUT_MAX + 1);

  typedef logic [YD_COUNTER_INDEX_W-1:0] counter_index_t;
  typedef logic [YD_COUNTER_W-1:0] counter_t;

  logic                                                read_q;
  counter_index_t                                      read_index_q;
  logic                                                read_hi_q;
  logic           [ YD_COUNTER_NUM-1:0][    StepW-1:0] step;
  logic           [ YD_COUNTER_NUM-1:0][PreCountW-1:0] pre_count;
  logic           [ YD_COUNTER_NUM-1:0]                zero_d;
  logic           [ YD_COUNTER_NUM-1:0]                zero_q;
  counter_index_t                                      sweep_index_d;
  counter_index_t                                      sweep_index_q;
  logic                                                sweep_pending_q;
  counter_index_t                                      sweep_slot_q;
  logic                                                sweep_write;
  logic                                                sweep_delay;
  logic                                                sweep_pending_d;
  counter_index_t                                      sweep_slot_d;
  // The counter file reads in every cycle out of reset, so its read enable is
  // the synchronized reset
  /* verilator lint_off SYNCASYNCNET */
  logic                                                ram_read_en;
  /* verilator lint_on SYNCASYNCNET */
  logic           [       RamAddrW-1:0]                ram_read_addr;
  logic           [       RamWidth-1:0]                ram_read_data;
  logic                                                ram_read_error;
  logic                                                word_fails;
  logic                                                ram_inject;
  counter_index_t                                      sum_index;
  counter_t                                            sum_base;
  counter_t                                            counter_sum;
  logic                                                latch_load;
  logic                                                latch_gate_en;
  logic                                                latch_clk;
  logic                                                latch_valid_q;
  counter_index_t                                      latch_index_q;
  logic           [YD_COUNTER_HI_W-1:0]                latch_hi_q;

  // Largest increment of each counter in one cycle
  function automatic int unsigned counter_step_max(int unsigned index);
    if (index >= YD_CNT_ACTIVITY && index < YD_CNT_ACTIVITY + YD_NUM_ENGINES) begin
      return (1 << YD_ACT_W) - 1;
    end
    if (index >= YD_CNT_TRAIN_DROP && index < YD_CNT_TRAIN_DROP + YD_NUM_ENGINES) begin
      return (1 << YD_DROP_W) - 1;
    end
    if (index == YD_CNT_PAGE_DROP) begin
      return YD_PAGE_CUT_MAX;
    end
    if (index inside {YD_CNT_FIFO_DROP, YD_CNT_FB_LATE, YD_CNT_FB_UNUSED, YD_CNT_QUEUE_DROP}) begin
      return YD_NUM_ENGINES;
    end
    return 1;
  endfunction

  function automatic logic [StepW-1:0] count_ones(logic [YD_NUM_ENGINES-1:0] bits);
    logic [StepW-1:0] total;
    total = '0;
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      total = total + StepW'(bits[e]);
    end
    return total;
  endfunction

  // Fold the events of the cycle into one step per counter
  always_comb begin
    step = '0;
    step[YD_CNT_RECORD] = StepW'(events_i.record);
    step[YD_CNT_DEMAND] = StepW'(events_i.demand);
    step[YD_CNT_SUPPRESSED] = StepW'(events_i.rec_suppressed);
    step[YD_CNT_FLUSH_DROP] = StepW'(events_i.rec_flush_drop);
    step[YD_CNT_ALLOC_MISS] = StepW'(events_i.alloc_miss);
    step[YD_CNT_DEAD_RESET] = StepW'(events_i.dead_reset);
    step[YD_CNT_EPOCH_CLOSE] = StepW'(events_i.epoch_close);
    step[YD_CNT_EPOCH_POSTPONED] = StepW'(events_i.epoch_postponed);
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      step[YD_CNT_ACTIVITY+e]   = StepW'(events_i.activity[e]);
      step[YD_CNT_TRAIN_DROP+e] = StepW'(events_i.train_drop[e]);
      step[YD_CNT_ISSUED+e]     = StepW'(events_i.issued[e]);
      step[YD_CNT_CONFIRMED+e]  = StepW'(events_i.confirmed[e]);
    end
    step[YD_CNT_FIFO_DROP] = count_ones(events_i.fifo_drop);
    step[YD_CNT_PAGE_DROP] = StepW'(events_i.page_drop);
    step[YD_CNT_FB_LATE] = count_ones(events_i.fb_late);
    step[YD_CNT_FB_UNUSED] = count_ones(events_i.fb_unused);
    step[YD_CNT_FILTER_DUP] = StepW'(events_i.filter_dup);
    step[YD_CNT_FILTER_PINNED] = StepW'(events_i.filter_pinned);
    step[YD_CNT_QUEUE_DROP] = count_ones(events_i.queue_drop);
    step[YD_CNT_MD_TAG_ERROR] = StepW'(events_i.md_tag_error);
  end

  // Pre-counters, each sized for SweepPeriod cycles of its largest step. The
  // step is registered first, so an event of cycle t reaches the pre-counter
  // at the end of t+1.
  for (genvar k = 0; k < YD_COUNTER_NUM; k++) begin : g_pre_count
    localparam int unsigned StepMax = counter_step_max(k);
    localparam int unsigned OwnStepW = $clog2(StepMax + 1);
    localparam int unsigned OwnPreW = $clog2(SweepPeriod * StepMax + 1);

    logic [OwnStepW-1:0] step_q;
    logic [ OwnPreW-1:0] pre_q;
    logic [   OwnPreW:0] pre_next;

    assign pre_next = ((sweep_write && sweep_slot_q == counter_index_t'(k)) ? '0 : {1'b0, pre_q}) +
        (OwnPreW + 1)'(step_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        step_q <= '0;
        pre_q  <= '0;
      end else begin
        step_q <= OwnStepW'(step[k]);
        if (clear_i) begin
          pre_q <= '0;
        end else begin
          pre_q <= pre_next[OwnPreW-1:0];
        end
      end
    end

    assign pre_count[k] = PreCountW'(pre_q);

    // Width and sweep period leave no room for a carry
    `YD_ASSERT_NEVER(pre_count_overflow, pre_next[OwnPreW])
    `YD_ASSERT(step_in_range, 32'(step[k]) <= StepMax)
  end

  // Read the register file for a counter read, otherwise for the sweep. A
  // read and a write of one word in one cycle return no defined word, so when
  // the counter read takes the word that the sweep is about to write, the
  // write waits one cycle and then shares the sum that the read returns.
  assign sweep_delay = read_i && sweep_pending_q && (sweep_slot_q == index_i);
  assign sweep_write = sweep_pending_q && !sweep_delay;
  assign sweep_pending_d = !read_i || sweep_delay;
  assign sweep_slot_d = sweep_delay ? sweep_slot_q : sweep_index_q;
  assign sweep_index_d = read_i ? sweep_index_q : sweep_index_q + 1'b1;
  assign ram_read_en = rst_ni;
  assign ram_read_addr = read_i ? RamAddrW'(index_i) : RamAddrW'(sweep_index_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_index_q   <= '0;
      sweep_pending_q <= 1'b0;
      sweep_slot_q    <= '0;
      read_q          <= 1'b0;
      read_index_q    <= '0;
      read_hi_q       <= 1'b0;
    end else begin
      sweep_index_q   <= sweep_index_d;
      sweep_pending_q <= sweep_pending_d;
      sweep_slot_q    <= sweep_slot_d;
      read_q          <= read_i;
      read_index_q    <= index_i;
      read_hi_q       <= hi_i;
    end
  end

  // Flip the parity of the next sweep write while an injection is armed
  assign ram_inject = par_inject_i && sweep_write;

  yd_ram_1r1w #(
      .DEPTH (RamDepth),
      .WIDTH (RamWidth),
      .PARITY(1'b1)
  ) u_counter_ram (
      .clk_i      (clk_i),
      .rd_en_i    (ram_read_en),
      .rd_addr_i  (ram_read_addr),
      .rd_data_o  (ram_read_data),
      .rd_error_o (ram_read_error),
      .wr_en_i    (sweep_write),
      .wr_addr_i  (RamAddrW'(sweep_slot_q)),
      .wr_data_i  (counter_sum),
      .wr_inject_i(ram_inject)
  );

  // Add the stored word and the pre-counter. A zero flag stands for a word
  // never written since reset or clear, whose parity flag is meaningless. A
  // held word that fails counts as zero, so the next write restarts it.
  assign sum_index = read_q ? read_index_q : sweep_slot_q;
  assign word_fails = ram_read_error && !zero_q[sum_index];
  assign sum_base = (zero_q[sum_index] || ram_read_error) ? '0 : ram_read_data;
  assign counter_sum = sum_base + YD_COUNTER_W'(pre_count[sum_index]);

  // Report a failing word with the write that restarts it, so each failure
  // counts once however often it is read before the sweep reaches it
  always_comb begin
    par_error_o          = '0;
    par_error_o.table_id = YD_PAR_EVENT_COUNTERS;
    par_error_o.valid    = sweep_write && word_fails;
    par_error_o.index    = YD_PAR_INDEX_W'(sweep_slot_q);
  end

  assign par_inject_taken_o = ram_inject;
  assign read_error_o = read_q && word_fails;

  // Mark words written by the sweep, and every word zero at a clear
  always_comb begin
    zero_d = zero_q;
    if (sweep_write) begin
      zero_d[sweep_slot_q] = 1'b0;
    end
    if (clear_i) begin
      zero_d = '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_q <= '1;
    end else begin
      zero_q <= zero_d;
    end
  end

  // Latch the high half at a low read. A low read of a failing word empties
  // the latch, so that no later high read pairs with the lost value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_valid_q <= 1'b0;
    end else if (clear_i || (read_q && !read_hi_q && word_fails)) begin
      latch_valid_q <= 1'b0;
    end else if (latch_load) begin
      latch_valid_q <= 1'b1;
    end
  end

  // Clock the latched index and half only in the sum cycle of a low read, and
  // during reset. A clear cannot fall in that cycle, so the gate needs no term
  // for it.
  assign latch_load = read_q && !read_hi_q && !word_fails;
  assign latch_gate_en = latch_load || !rst_ni;

  yd_clock_gate u_latch_gate (
      .clk_i    (clk_i),
      .en_i     (latch_gate_en),
      .test_en_i(test_en_i),
      .clk_o    (latch_clk)
  );

  always_ff @(posedge latch_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_index_q <= '0;
      latch_hi_q    <= '0;
    end else begin
      latch_index_q <= read_index_q;
      latch_hi_q    <= counter_sum[YD_COUNTER_W-1-:YD_COUNTER_HI_W];
    end
  end

  // Form the counter read data in the cycle after the read
  always_comb begin
    image_o = '0;
    if (!read_hi_q) begin
      image_o = counter_sum[YD_APB_DATA_W-1:0];
    end else if (latch_valid_q && latch_index_q == read_index_q) begin
      image_o[YD_COUNTER_HI_W-1:0] = latch_hi_q;
    end else begin
      image_o[YD_COUNTER_HI_W-1:0] = counter_sum[YD_COUNTER_W-1-:YD_COUNTER_HI_W];
    end
  end

  // Counter sweep. A stolen read slot is always followed by a sweep read,
  // and a held write always lands in the next cycle, which bounds the sweep
  // period used to size the pre-counters.
  `YD_ASSERT(sweep_resumes, read_i |=> !read_i)
  `YD_ASSERT(held_write_lands, sweep_delay |=> sweep_write && read_q)
  `YD_ASSERT(read_meets_own_write, read_q && sweep_pending_q |-> sweep_slot_q == read_index_q)
  `YD_ASSERT_NEVER(read_meets_clear, read_q && clear_i)
  `YD_ASSERT_NEVER(ram_collision,
                   ram_read_en && sweep_write && ram_read_addr == RamAddrW'(sweep_slot_q))
  `YD_ASSERT_KNOWN(counter_sum_known, counter_sum)
  `YD_ASSERT_KNOWN(zero_flags_known, zero_q)
  `YD_ASSERT_KNOWN(report_known, {par_error_o.valid, read_error_o, par_inject_taken_o})
  `YD_ASSERT(report_with_write, par_error_o.valid |-> sweep_write)
  `YD_ASSERT(taken_with_write, par_inject_taken_o |-> sweep_write && par_inject_i)
  `YD_COVER(cover_read_error, read_error_o)
  `YD_COVER(cover_held_write_error, par_error_o.valid && read_q)
  `YD_COVER(cover_held_write, sweep_delay)
  `YD_COVER(cover_clear_while_sweeping, clear_i && sweep_write)

`ifndef SYNTHESIS
  // Count the cycles since each word was last written, to check the period
  // that sizes the pre-counters
  logic [YD_COUNTER_NUM-1:0][SweepAgeW-1:0] sweep_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_age_q <= '0;
    end else begin
      for (int k = 0; k < YD_COUNTER_NUM; k++) begin
        if (sweep_write && sweep_slot_q == counter_index_t'(k)) begin
          sweep_age_q[k] <= '0;
        end else if (sweep_age_q[k] != '1) begin
          sweep_age_q[k] <= sweep_age_q[k] + 1'b1;
        end
      end
    end
  end

  for (genvar k = 0; k < YD_COUNTER_NUM; k++) begin : g_sweep_age
    `YD_ASSERT(sweep_period_bound, sweep_age_q[k] < SweepAgeW'(SweepPeriod))
  end
`endif

  // Latched high half holds while its gate is closed
  `YD_ASSERT(latch_holds, !$past(latch_gate_en) && !$past(test_en_i) |-> $stable({latch_index_q,
                                                                                  latch_hi_q}))

endmodule
