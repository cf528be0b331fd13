// Spatial pattern history

`include "yd_assert.svh"

module yd_spatial_pattern
  import yd_pkg::*;
#(
    parameter int unsigned Rows        = 512,
    parameter int unsigned RegionLines = 32,

    localparam int unsigned RowW     = $clog2(Rows),
    localparam int unsigned PatternW = 2 * RegionLines
) (
    input logic clk_i,
    input logic clk_en_i,
    // The assertion macros also sample the reset for their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic test_en_i,
    input logic flush_i,

    input logic            lookup_i,
    input logic            lookup_hit_i,
    input logic [RowW-1:0] lookup_row_i,

    input logic                   arrive_i,
    input logic [       RowW-1:0] arrive_row_i,
    input logic [RegionLines-1:0] arrive_footprint_i,

    output logic [PatternW-1:0] predict_data_o,
    output logic                issue_on_hit_o,
    output logic                issue_on_miss_o,
    output logic                update_drop_o,
    output logic                write_o,
    output logic                busy_o,

    input  logic          par_inject_i,
    output logic          par_inject_taken_o,
    output yd_par_error_t par_error_o
);

  localparam int unsigned Banks = 4;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned BankRows = Rows / Banks;
  localparam int unsigned BankRowW = $clog2(BankRows);
  localparam logic [PatternW-1:0] CounterHighBits = {RegionLines{2'b10}};

  // Conflict buffer
  localparam int unsigned UpdateDepth = 2;
  localparam int unsigned UpdateCountW = $clog2(UpdateDepth + 1);

  typedef logic [RowW-1:0] row_t;

  typedef struct packed {
    row_t                   row;
    logic [RegionLines-1:0] footprint;
  } update_t;

  // Pattern banks
  logic    [       Banks-1:0]               bank_read;
  logic    [       Banks-1:0][BankRowW-1:0] bank_read_row;
  logic    [       Banks-1:0][PatternW-1:0] bank_read_data;
  logic    [       Banks-1:0]               bank_read_error;
  logic    [       Banks-1:0]               bank_inject;
  logic    [       Banks-1:0]               bank_write;
  logic    [       Banks-1:0][PatternW-1:0] bank_write_data;
  logic    [    BankRows-1:0]               row_valid_q;
  logic    [    BankRows-1:0]               row_valid_d;
  logic                                     predict_read;
  logic                                     predict_forward;
  logic    [       BankW-1:0]               predict_bank_q;
  logic                                     predict_valid_q;
  logic                                     update_valid_q;
  logic                                     update_fill_q;
  logic    [    BankRowW-1:0]               write_row;
  logic    [       BankW-1:0]               write_bank;

  // Pattern update
  update_t                                  arrive_update;
  update_t [ UpdateDepth-1:0]               update_q;
  logic    [ UpdateDepth-1:0]               update_write;
  logic    [ UpdateDepth-1:0]               update_open;
  logic    [ UpdateDepth-1:0]               update_clk_en;
  logic    [ UpdateDepth-1:0]               update_clk;
  logic    [UpdateCountW-1:0]               update_count_q;
  update_t [   UpdateDepth:0]               contender;
  logic    [   UpdateDepth:0]               contender_valid;
  logic    [   UpdateDepth:0]               contender_blocked;
  logic    [   UpdateDepth:0]               contender_free;
  logic    [   UpdateDepth:0]               contender_free_of_lookup;
  logic                                     issue_on_hit;
  logic                                     issue_on_miss;
  logic    [   UpdateDepth:0]               pick;
  update_t                                  head;
  logic                                     issue;
  logic                                     issue_from_buffer;
  logic    [UpdateCountW-1:0]               tail;
  logic                                     arrive_enters;
  logic                                     update_drop;
  logic                                     write_pending_q;
  update_t                                  write_update_q;
  logic    [    PatternW-1:0]               predict_word;
  logic    [    PatternW-1:0]               write_word;
  logic    [    PatternW-1:0]               write_old;
  logic                                     predict_fails;
  logic                                     write_fails;
  logic    [    PatternW-1:0]               write_new;

  // Flops without a group enable
  logic plain_clk;

  yd_clock_gate u_plain_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_i),
      .test_en_i(test_en_i),
      .clk_o    (plain_clk)
  );

  // Read the prediction on a lookup that misses the accumulation table
  assign predict_read = lookup_i && !lookup_hit_i;

  // A prediction read of the row that is written in the same cycle would get
  // an undefined word, so it is not made. The bank then still holds the word
  // that the update read of that row returned in the cycle before, which is
  // the row the prediction must see.
  assign predict_forward = predict_read && write_pending_q && (lookup_row_i == write_update_q.row);

  assign arrive_update.row = arrive_row_i;
  assign arrive_update.footprint = arrive_footprint_i;

  // Let the oldest update that is free read, the arrival counting as the
  // youngest. Updates of one row share a bank and block together, so they
  // still read in arrival order.
  always_comb begin
    for (int unsigned u = 0; u < UpdateDepth; u++) begin
      contender[u] = update_q[u];
      contender_valid[u] = update_count_q > UpdateCountW'(u);
    end
    contender[UpdateDepth] = arrive_update;
    contender_valid[UpdateDepth] = arrive_i;
    for (int unsigned u = 0; u <= UpdateDepth; u++) begin
      contender_blocked[u] = (predict_read &&
                              (lookup_row_i[BankW-1:0] == contender[u].row[BankW-1:0])) ||
          (write_pending_q && (write_update_q.row == contender[u].row));
      contender_free[u] = contender_valid[u] &&
          !(write_pending_q && (write_update_q.row == contender[u].row));
      contender_free_of_lookup[u] = contender_free[u] &&
          !(lookup_i && (lookup_row_i[BankW-1:0] == contender[u].row[BankW-1:0]));
    end
  end

  // Decide whether an update reads both ways and let the tag compare choose
  // last, which keeps it off the paths to the drop and activity outputs
  assign issue_on_hit  = |contender_free;
  assign issue_on_miss = |contender_free_of_lookup;

  always_comb begin
    logic found;
    found = 1'b0;
    pick  = '0;
    head  = contender[UpdateDepth];
    for (int unsigned u = 0; u <= UpdateDepth; u++) begin
      if (!found && contender_valid[u] && !contender_blocked[u]) begin
        found = 1'b1;
        pick[u] = 1'b1;
        head = contender[u];
      end
    end
  end

  assign issue = |pick;
  assign issue_from_buffer = |pick[UpdateDepth-1:0];

  // Route the prediction read and the update read to their banks

  assign write_bank = write_update_q.row[BankW-1:0];
  assign write_row  = write_update_q.row[RowW-1:BankW];

  // The first write to a row index after reset or a flush also writes zeros
  // to that index in the other three banks. One valid flop then serves the
  // four rows, and only one update writes in a cycle, so those write ports
  // are free. A filling write starts from an invalid row, so no counter
  // exceeds 1 and the high bits can be shared with the other banks.
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      if (predict_read && (lookup_row_i[BankW-1:0] == BankW'(b))) begin
        bank_read[b] = !predict_forward;
        bank_read_row[b] = lookup_row_i[RowW-1:BankW];
      end else begin
        bank_read[b] = issue && (head.row[BankW-1:0] == BankW'(b));
        bank_read_row[b] = head.row[RowW-1:BankW];
      end
      bank_write[b] = write_pending_q && (update_fill_q || (write_bank == BankW'(b)));
      bank_write_data[b] = (write_bank == BankW'(b)) ? write_new : (write_new & CounterHighBits);
    end
  end

  // Flip the parity of every bank the next write touches while armed
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    assign bank_inject[b] = par_inject_i && bank_write[b];

    yd_ram_1r1w #(
        .DEPTH (BankRows),
        .WIDTH (PatternW),
        .PARITY(1'b1)
    ) u_pattern (
        .clk_i      (clk_i),
        .rd_en_i    (bank_read[b]),
        .rd_addr_i  (bank_read_row[b]),
        .rd_data_o  (bank_read_data[b]),
        .rd_error_o (bank_read_error[b]),
        .wr_en_i    (bank_write[b]),
        .wr_addr_i  (write_row),
        .wr_data_i  (bank_write_data[b]),
        .wr_inject_i(bank_inject[b])
    );
  end

  assign par_inject_taken_o = par_inject_i && write_pending_q;

  // Sample the row valid flops with the reads. A read in a flush cycle sees
  // its row invalid. An update also notes whether its row index is written
  // in its read cycle, which sets the flop it will find at its own write. A
  // forwarded prediction takes the validity that the update read saw.
  always_ff @(posedge plain_clk) begin
    predict_bank_q  <= lookup_row_i[BankW-1:0];
    predict_valid_q <= row_valid_q[lookup_row_i[RowW-1:BankW]] && !flush_i &&
        !(predict_forward && !update_valid_q);
    update_valid_q  <= row_valid_q[head.row[RowW-1:BankW]] && !flush_i;
    update_fill_q   <= !row_valid_q[head.row[RowW-1:BankW]] &&
        !(write_pending_q && (write_row == head.row[RowW-1:BankW]));
  end

  // Set a row valid flop on each update write, clear all on a flush
  always_comb begin
    row_valid_d = row_valid_q;
    if (write_pending_q) begin
      row_valid_d[write_row] = 1'b1;
    end
    if (flush_i) begin
      row_valid_d = '0;
    end
  end

  always_ff @(posedge plain_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= '0;
    end else begin
      row_valid_q <= row_valid_d;
    end
  end

  // Return the predicted row, zero when it was never written or fails its
  // parity check. A forwarded prediction takes the check of the update read.
  assign predict_word   = bank_read_data[predict_bank_q];
  assign predict_fails  = predict_valid_q && bank_read_error[predict_bank_q];
  assign predict_data_o = (predict_valid_q && !predict_fails) ? predict_word : '0;

  // Queue updates that cannot read at once, drop one that finds no room
  assign update_drop = arrive_i && (update_count_q == UpdateCountW'(UpdateDepth)) &&
      !(lookup_hit_i ? issue_on_hit : issue_on_miss);
  assign arrive_enters = arrive_i && !pick[UpdateDepth] && !update_drop;
  assign tail = update_count_q - UpdateCountW'(issue_from_buffer);

  always_ff @(posedge plain_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      update_count_q <= '0;
    end else if (flush_i) begin
      update_count_q <= '0;
    end else begin
      update_count_q <= update_count_q - UpdateCountW'(issue_from_buffer) +
          UpdateCountW'(arrive_enters);
    end
  end

  // Close the gap left by a read, then append the arrival
  assign update_write[0] = pick[0] || (arrive_enters && (tail == '0));
  assign update_write[1] = arrive_enters && (tail == UpdateCountW'(1));

  // Open a slot's gate in every cycle in which it may change. Whether it
  // does depends on the lookup's bank and tag compare, which must not reach
  // a gate enable, so the slots keep hold multiplexers.
  assign update_open[0]  = (update_count_q != '0) || arrive_i;
  assign update_open[1]  = (update_count_q != '0) && arrive_i;

  for (genvar u = 0; u < UpdateDepth; u++) begin : g_update
    update_t slot_q;

    assign update_clk_en[u] = clk_en_i && update_open[u];

    yd_clock_gate u_update_gate (
        .clk_i    (clk_i),
        .en_i     (update_clk_en[u]),
        .test_en_i(test_en_i),
        .clk_o    (update_clk[u])
    );

    // The front slot also takes the one behind it
    if (u == 0) begin : g_front
      always_ff @(posedge update_clk[u]) begin
        if (arrive_enters && (tail == '0)) begin
          slot_q <= arrive_update;
        end else if (pick[0]) begin
          slot_q <= update_q[1];
        end
      end
    end else begin : g_behind
      always_ff @(posedge update_clk[u]) begin
        if (update_write[u]) begin
          slot_q <= arrive_update;
        end
      end
    end

    assign update_q[u] = slot_q;

    `YD_ASSERT(update_hold,
               !$past(update_clk_en[u]) && !$past(test_en_i) |-> update_q[u] == $past(update_q[u]))
    `YD_ASSERT(update_write_open, update_write[u] |-> update_open[u])
  end

  // Write the updated row the cycle after its read
  always_ff @(posedge plain_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pending_q <= 1'b0;
    end else begin
      write_pending_q <= issue && !flush_i;
    end
  end

  always_ff @(posedge plain_clk) begin
    write_update_q <= head;
  end

  // Update a failing row from zero, as one that was never written, and
  // report it with that write
  assign write_word  = bank_read_data[write_bank];
  assign write_fails = write_pending_q && update_valid_q && bank_read_error[write_bank];
  assign write_old   = (update_valid_q && !write_fails) ? write_word : '0;

  always_comb begin
    par_error_o = '0;
    par_error_o.valid = write_fails;
    par_error_o.table_id = YD_PAR_SPATIAL_PATTERN;
    par_error_o.index = YD_PAR_INDEX_W'(write_row);
  end

  always_comb begin
    for (int unsigned i = 0; i < RegionLines; i++) begin
      logic [1:0] counter;
      counter = write_old[2*i+:2];
      if (write_update_q.footprint[i]) begin
        write_new[2*i+:2] = (counter == 2'd3) ? counter : counter + 2'd1;
      end else begin
        write_new[2*i+:2] = (counter == 2'd0) ? counter : counter - 2'd1;
      end
    end
  end

  // Plain flops hold while the engine is closed
  `YD_ASSERT(plain_hold,
             !$past(clk_en_i) && !$past(test_en_i) |->
             {predict_bank_q, predict_valid_q, update_valid_q, update_fill_q, row_valid_q,
              update_count_q, write_pending_q, write_update_q} ==
             $past({predict_bank_q, predict_valid_q, update_valid_q, update_fill_q, row_valid_q,
                    update_count_q, write_pending_q, write_update_q}))

  // The banks run on the free clock. The zero writes are not counted as
  // activity, so every bank must stay idle while the engine is closed.
  `YD_ASSERT_NEVER(banks_idle_when_closed, !clk_en_i && ((bank_read != '0) || (bank_write != '0)))

  // Drive the outputs
  assign issue_on_hit_o = issue_on_hit;
  assign issue_on_miss_o = issue_on_miss;
  assign update_drop_o = update_drop;
  assign write_o = write_pending_q;
  assign busy_o = (update_count_q != '0) || write_pending_q;

  // Idle buffer. With the buffer empty, no write pending and no arrival, no
  // update reads or writes a bank. The engine's quiet check relies on this
  // and on every pending write reaching a bank.
  `YD_ASSERT(quiet_without_arrival,
             !busy_o && !arrive_i |-> !issue && !update_drop && (bank_write == '0))
  `YD_ASSERT(write_reaches_bank, (bank_write != '0) == write_pending_q)

  // Pattern banks and conflict buffer
  `YD_ASSERT_NEVER(
      update_overflow,
      arrive_enters && (update_count_q == UpdateCountW'(UpdateDepth)) && !issue_from_buffer)
  `YD_ASSERT(update_count_in_range, update_count_q <= UpdateCountW'(UpdateDepth))
  `YD_ASSERT_NEVER(update_same_row_in_flight,
                   issue && write_pending_q && (write_update_q.row == head.row))
  `YD_ASSERT_ONEHOT0(PickOneHot, pick)
  `YD_ASSERT(tail_in_range, arrive_enters |-> tail < UpdateCountW'(UpdateDepth))
  `YD_ASSERT_NEVER(row_order_kept01,
                   pick[1] && contender_valid[0] && contender[0].row == contender[1].row)
  `YD_ASSERT_NEVER(row_order_kept02,
                   pick[2] && contender_valid[0] && contender[0].row == contender[2].row)
  `YD_ASSERT_NEVER(row_order_kept12,
                   pick[2] && contender_valid[1] && contender[1].row == contender[2].row)
  `YD_ASSERT(write_data_known, write_pending_q |-> !$isunknown(write_new))
  `YD_ASSERT(fill_high_bits_clear,
             write_pending_q && update_fill_q |-> (write_new & CounterHighBits) == '0)
  `YD_ASSERT(bank_reads_counted,
             $countones(bank_read) == 32'(predict_read && !predict_forward) + 32'(issue))
  `YD_ASSERT(forward_word_held, predict_forward |=> predict_word == $past(write_word))
  `YD_ASSERT(issue_split, issue == (lookup_hit_i ? issue_on_hit : issue_on_miss))

  // A failing row reads as zero and restarts from zero
  `YD_ASSERT(failed_row_reads_zero, predict_fails |-> predict_data_o == '0)
  `YD_ASSERT(failed_row_restarts,
             write_fails |-> (write_new & CounterHighBits) == '0 && !update_fill_q)
  `YD_ASSERT(taken_when_armed, par_inject_taken_o |-> par_inject_i)
  `YD_ASSERT(taken_with_write, par_inject_taken_o == (bank_inject != '0))

  `YD_COVER(cover_predict_fails, predict_fails)
  `YD_COVER(cover_write_fails, write_fails)
  `YD_COVER(cover_bank_conflict, contender_valid[0] && contender_blocked[0])
  `YD_COVER(cover_pass_blocked, issue && !pick[0] && contender_valid[0])

endmodule
