// Sandbox cover points

// The checks read only some fields of the structs they are given
/* verilator lint_off UNUSEDSIGNAL */
module yd_sandbox_cover
  import yd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic confirm_valid_i,
    input logic confirm_bank_i,
    input logic [YD_SB_SET_W-1:0] confirm_set_i,
    input logic confirm_meets_insert_i,
    input logic insert_same_tag_i,
    input logic insert_same_pc_i,
    input logic [YD_SB_WAYS-1:0] confirm_match_i,
    input logic [YD_SB_WAYS-1:0] confirm_pinned_i,
    input logic [YD_SB_WAYS-1:0] confirm_used_i,
    input logic [YD_SB_WAYS-1:0] confirm_valid_ways_i,
    input logic [YD_SB_WAYS-1:0] confirm_word_match_i,
    input logic [YD_SB_WAY_W-1:0] victim_i,
    input logic confirm_count_i,
    input logic filter_valid_i,
    input logic filter_hit_i,
    input logic filter_reuse_i,
    input logic [YD_SB_WAYS-1:0] filter_drop_i,
    input logic [YD_SB_WAYS-1:0] filter_match_i,
    input logic [YD_SB_WAYS-1:0] filter_pinned_i,
    input logic unpin_valid_i,
    input yd_sb_loc_t unpin_loc_i,
    input logic invalidate_valid_i,
    input yd_sb_loc_t invalidate_loc_i
);

  logic confirm_in_issue;
  logic confirm_in_invalidate;

  assign confirm_in_issue = confirm_valid_i && unpin_valid_i && unpin_loc_i.bank == confirm_bank_i
      && unpin_loc_i.set == confirm_set_i && confirm_match_i[unpin_loc_i.way];
  // The invalidate is ordered ahead of the compare, so the dropped way's own
  // word is matched here rather than the compare's result
  assign confirm_in_invalidate = confirm_valid_i && invalidate_valid_i
      && invalidate_loc_i.bank == confirm_bank_i && invalidate_loc_i.set == confirm_set_i
      && confirm_valid_ways_i[invalidate_loc_i.way] && !confirm_used_i[invalidate_loc_i.way]
      && confirm_word_match_i[invalidate_loc_i.way];

  // Confirmation meeting the insert of its own line
  confirm_on_insert_same_pc: cover property (@(posedge clk_i) disable iff (!rst_ni)
      confirm_valid_i && confirm_meets_insert_i && insert_same_tag_i && insert_same_pc_i);
  confirm_on_insert_other_pc: cover property (@(posedge clk_i) disable iff (!rst_ni)
      confirm_valid_i && confirm_meets_insert_i && insert_same_tag_i && !insert_same_pc_i);
  insert_evicts_confirmed_way: cover property (@(posedge clk_i) disable iff (!rst_ni)
      confirm_valid_i && confirm_meets_insert_i && confirm_valid_ways_i[victim_i]
      && confirm_word_match_i[victim_i]);

  // Hits that count nothing
  pinned_hit_counts_nothing: cover property (@(posedge clk_i) disable iff (!rst_ni)
      confirm_valid_i && |(confirm_match_i & confirm_pinned_i) && !confirm_count_i);
  hit_on_used_entry: cover property (@(posedge clk_i) disable iff (!rst_ni)
      confirm_valid_i && |(confirm_word_match_i & confirm_valid_ways_i & confirm_used_i));

  // Confirmation in the issue and invalidate cycles of its line
  confirm_in_issue_handshake:
  cover property (@(posedge clk_i) disable iff (!rst_ni) confirm_in_issue);
  confirm_in_invalidate_cycle:
  cover property (@(posedge clk_i) disable iff (!rst_ni) confirm_in_invalidate);

  // Candidate of the line that its own survival drops, into the dropped way
  // and into a lower invalid way
  candidate_of_dropped_line: cover property (@(posedge clk_i) disable iff (!rst_ni)
      filter_valid_i && filter_reuse_i && filter_drop_i[victim_i]);
  candidate_of_dropped_line_lower_way: cover property (@(posedge clk_i) disable iff (!rst_ni)
      filter_valid_i && filter_reuse_i && !filter_drop_i[victim_i]);

  // Duplicates of a queued line and of an issued line
  duplicate_of_queued_line: cover property (@(posedge clk_i) disable iff (!rst_ni)
      filter_valid_i && filter_hit_i && |(filter_match_i & filter_pinned_i));
  duplicate_of_issued_line: cover property (@(posedge clk_i) disable iff (!rst_ni)
      filter_valid_i && filter_hit_i && !(|(filter_match_i & filter_pinned_i)));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind yd_sandbox yd_sandbox_cover u_cover (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .confirm_valid_i       (confirm_valid_q),
    .confirm_bank_i        (confirm_q.bank),
    .confirm_set_i         (confirm_q.set),
    .confirm_meets_insert_i(confirm_meets_insert),
    .insert_same_tag_i     (filter_tag == confirm_q.tag),
    .insert_same_pc_i      (insert_matches_probe),
    .confirm_match_i       (confirm_match),
    .confirm_pinned_i      (confirm_pinned),
    .confirm_used_i        (confirm_set_valid & ~fresh_q[confirm_q.bank][confirm_q.set]),
    .confirm_valid_ways_i  (confirm_set_valid),
    .confirm_word_match_i  ({
      confirm_word[3].tag == confirm_q.tag && confirm_word[3].pc_hash == confirm_q.pc_hash,
      confirm_word[2].tag == confirm_q.tag && confirm_word[2].pc_hash == confirm_q.pc_hash,
      confirm_word[1].tag == confirm_q.tag && confirm_word[1].pc_hash == confirm_q.pc_hash,
      confirm_word[0].tag == confirm_q.tag && confirm_word[0].pc_hash == confirm_q.pc_hash
    }),
    .victim_i              (victim),
    .confirm_count_i       (confirm_count),
    .filter_valid_i        (filter_valid_q),
    .filter_hit_i          (filter_hit),
    .filter_reuse_i        (filter_reuse),
    .filter_drop_i         (filter_drop),
    .filter_match_i        (filter_match),
    .filter_pinned_i       (filter_set_pinned),
    .unpin_valid_i         (unpin_valid_i),
    .unpin_loc_i           (unpin_loc_i),
    .invalidate_valid_i    (invalidate_now),
    .invalidate_loc_i      (invalidate_loc_i)
);
