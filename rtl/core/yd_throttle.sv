// Feedback throttle

`include "yd_assert.svh"

module yd_throttle
  import yd_pkg::*;
(
    input logic clk_i,
    // The assertions sample the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input yd_cfg_t                            cfg_i,
    input logic         [YD_CONGESTION_W-1:0] congestion_i,
    input yd_feedback_t                       fb_unused_i,
    input yd_feedback_t                       fb_late_i,
    input logic         [ YD_NUM_ENGINES-1:0] issued_i,

    output logic                [YD_CONGESTION_W-1:0] congestion_o,
    output yd_degree_t                                congestion_clamp_o,
    output yd_degree_t          [ YD_NUM_ENGINES-1:0] degree_cap_o,
    output yd_throttle_status_t                       status_o,
    output logic                [ YD_NUM_ENGINES-1:0] evt_fb_unused_o,
    output logic                [ YD_NUM_ENGINES-1:0] evt_fb_late_o
);

  localparam int unsigned ProductW = 2 * YD_WINDOW_W;
  localparam yd_degree_t CapMax = YD_DEGREE_W'(YD_MAX_DEGREE);
  localparam yd_degree_t CapMin = YD_DEGREE_W'(1);
  localparam logic [YD_WINDOW_W-1:0] CountMax = '1;

  typedef logic [YD_WINDOW_W-1:0] count_t;
  typedef logic [YD_CONGESTION_W-1:0] level_t;

  // Entry registers
  level_t                          congestion_q;
  logic                            fb_unused_valid_q;
  logic                            fb_late_valid_q;
  yd_engine_e                      fb_unused_engine_q;
  yd_engine_e                      fb_late_engine_q;

  count_t                          window;
  count_t                          high_limit;
  logic       [     YD_WINDOW_W:0] low_limit;
  logic       [      ProductW-1:0] product;

  count_t     [YD_NUM_ENGINES-1:0] issued_d;
  count_t     [YD_NUM_ENGINES-1:0] issued_q;
  count_t     [YD_NUM_ENGINES-1:0] unused_d;
  count_t     [YD_NUM_ENGINES-1:0] unused_q;
  count_t     [YD_NUM_ENGINES-1:0] late_d;
  count_t     [YD_NUM_ENGINES-1:0] late_q;
  yd_degree_t [YD_NUM_ENGINES-1:0] cap_d;
  yd_degree_t [YD_NUM_ENGINES-1:0] cap_q;

  logic       [YD_NUM_ENGINES-1:0] unused_hit;
  logic       [YD_NUM_ENGINES-1:0] late_hit;
  logic       [YD_NUM_ENGINES-1:0] window_end;
  count_t     [YD_NUM_ENGINES-1:0] unused_total;
  count_t     [YD_NUM_ENGINES-1:0] late_total;
  count_t     [YD_NUM_ENGINES-1:0] issued_total;
  count_t                          end_unused;
  logic                            share_high;
  logic                            share_low;

  // Saturating increment of a feedback count
  function automatic count_t count_up(count_t value, logic event_valid);
    if (event_valid && value != CountMax) begin
      return value + 1'b1;
    end
    return value;
  endfunction

  // Register congestion and feedback on entry. Only the valid bits and the
  // congestion level are reset, and the engine fields load every cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      congestion_q      <= '0;
      fb_unused_valid_q <= 1'b0;
      fb_late_valid_q   <= 1'b0;
    end else begin
      congestion_q      <= congestion_i;
      fb_unused_valid_q <= fb_unused_i.valid;
      fb_late_valid_q   <= fb_late_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    fb_unused_engine_q <= fb_unused_i.engine;
    fb_late_engine_q   <= fb_late_i.engine;
  end

  // Select the congestion clamp of the registered level
  assign congestion_o = congestion_q;
  assign congestion_clamp_o = cfg_i.congestion_clamp[congestion_q];

  // Form the limits from P = U x W. The share is above U / 256 when
  // 256 x unused > P, which holds exactly when unused > P[15:8], and below
  // half of it when 512 x unused < P, which holds exactly when
  // 2 x unused < ceil(P / 256).
  assign window = cfg_i.throttle_window;
  assign product = ProductW'(cfg_i.throttle_window) * ProductW'(cfg_i.throttle_unused);
  assign high_limit = product[ProductW-1:YD_WINDOW_W];
  assign low_limit = {1'b0, high_limit} + (YD_WINDOW_W + 1)'(product[YD_WINDOW_W-1:0] != '0);

  // Decode feedback per engine
  always_comb begin
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      unused_hit[e] = fb_unused_valid_q && (fb_unused_engine_q == yd_engine_e'(e));
      late_hit[e]   = fb_late_valid_q && (fb_late_engine_q == yd_engine_e'(e));
    end
  end

  // Count the cycle's events. The window ends at the issue that brings the
  // count to WINDOW, and a window shortened below the count ends at the next
  // issue, so the issued count stays below 255 and needs no saturation.
  always_comb begin
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      unused_total[e] = count_up(unused_q[e], unused_hit[e]);
      late_total[e]   = count_up(late_q[e], late_hit[e]);
      issued_total[e] = issued_q[e] + count_t'(issued_i[e]);
      window_end[e]   = issued_i[e] && (window != '0) && (issued_total[e] >= window);
    end
  end

  // Compare the share of the ending window. The issue port takes one
  // prefetch a cycle, so one comparison serves every engine.
  always_comb begin
    end_unused = '0;
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      if (issued_i[e]) begin
        end_unused = unused_total[e];
      end
    end
  end

  assign share_high = end_unused > high_limit;
  assign share_low  = {1'b0, end_unused, 1'b0} < {1'b0, low_limit};

  // Step the caps at window ends
  always_comb begin
    for (int e = 0; e < YD_NUM_ENGINES; e++) begin
      issued_d[e] = issued_total[e];
      unused_d[e] = unused_total[e];
      late_d[e]   = late_total[e];
      cap_d[e]    = cap_q[e];

      if (window == '0) begin
        issued_d[e] = '0;
        unused_d[e] = '0;
        late_d[e]   = '0;
        cap_d[e]    = CapMax;
      end else if (window_end[e]) begin
        issued_d[e] = '0;
        unused_d[e] = '0;
        late_d[e]   = '0;
        if (share_high && cap_q[e] > CapMin) begin
          cap_d[e] = cap_q[e] - 1'b1;
        end else if (share_low && cap_q[e] < CapMax) begin
          cap_d[e] = cap_q[e] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      unused_q <= '0;
      late_q   <= '0;
      cap_q    <= {YD_NUM_ENGINES{CapMax}};
    end else begin
      issued_q <= issued_d;
      unused_q <= unused_d;
      late_q   <= late_d;
      cap_q    <= cap_d;
    end
  end

  // Only the throttle and clamp fields of the configuration and the engine
  // of each feedback event are used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs          = ^{cfg_i, fb_unused_i.line, fb_late_i.line};
  /* verilator lint_on UNUSEDSIGNAL */

  // Drive the caps, the status and the feedback events
  assign degree_cap_o           = cap_q;
  assign status_o.cap           = cap_q;
  assign status_o.window_issued = issued_q;
  assign status_o.window_unused = unused_q;
  assign status_o.window_late   = late_q;
  assign evt_fb_unused_o        = unused_hit;
  assign evt_fb_late_o          = late_hit;

  // Caps stay in range
  for (genvar e = 0; e < YD_NUM_ENGINES; e++) begin : g_checks
    `YD_ASSERT(cap_in_range, cap_q[e] >= CapMin && cap_q[e] <= CapMax)
    `YD_ASSERT(cap_steps_by_one, cap_q[e] == $past(cap_q[e]) || cap_q[e] == $past(cap_q[e]
               ) + 1'b1 || cap_q[e] == $past(cap_q[e]) - 1'b1 || cap_q[e] == CapMax)
    `YD_ASSERT(cap_moves_at_window_end,
               cap_q[e] != $past(cap_q[e]) |-> $past(window_end[e] || window == '0))
  end

  `YD_ASSERT_ONEHOT0(OneIssuePerCycle, issued_i)
  `YD_ASSERT_KNOWN(feedback_valid_known, {fb_unused_valid_q, fb_late_valid_q, issued_i})
  `YD_ASSERT_KNOWN(congestion_known, congestion_q)
  `YD_ASSERT_KNOWN(cap_known, cap_q)
  `YD_COVER(cover_unused_and_late_same_cycle,
            fb_unused_valid_q && fb_late_valid_q && fb_unused_engine_q == fb_late_engine_q)

endmodule
