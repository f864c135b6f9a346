module umt_sched_merge_fv
  import umt_pkg::*;
  import umt_sched_pkg::*;
  import umt_fv_pkg::*;
#(
  parameter int unsigned DECODE_COUNT = NUM_DECODES,
  parameter int unsigned CCE_COUNT = BANK_CCES,
  parameter int unsigned CLASS_COUNT = NUM_CLASSES,
  parameter int unsigned TRACK_DEPTH = 6,
  // first cces below this, and rntis below this index only
  parameter int unsigned CCE_LIMIT = CCE_COUNT / 2,
  parameter int unsigned RNTI_LIMIT = NUM_RNTI
) (
  input logic clk_i,
  input logic rst_ni,
  input logic clear_i,
  input logic take_i,
  input sched_pair_t pair_i
);

  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH + 1);
  localparam int unsigned DESC_IDX_W = $clog2(NUM_DESC);
  localparam int unsigned DEC_IDX_W = $clog2(DECODE_COUNT);
  localparam int unsigned DEC_CNT_W = $clog2(DECODE_COUNT + 1);

  // unit under proof, with the decode list ram of one context
  logic [DEC_CNT_W-1:0] decodes_q;
  logic pair_done;
  logic new_decode;
  al_e new_al;
  logic new_pbch;
  logic [DEC_IDX_W-1:0] new_idx;
  logic merged;
  logic skip_valid;
  skip_entry_t skip_entry;
  logic list_full;
  logic invalid;
  logic dec_re;
  logic [DEC_IDX_W-1:0] dec_raddr;
  logic [$bits(decode_t)-1:0] dec_rdata;
  logic dec_we;
  logic [DEC_IDX_W-1:0] dec_waddr;
  decode_t dec_wdata;
  logic busy;

  umt_sched_merge #(
    .DECODE_COUNT(DECODE_COUNT),
    .CCE_COUNT   (CCE_COUNT),
    .CLASS_COUNT (CLASS_COUNT)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (clear_i),
    .take_i      (take_i),
    .pair_i      (pair_i),
    .decodes_i   (decodes_q),
    .pair_done_o (pair_done),
    .new_o       (new_decode),
    .new_al_o    (new_al),
    .new_pbch_o  (new_pbch),
    .new_idx_o   (new_idx),
    .merged_o    (merged),
    .skip_valid_o(skip_valid),
    .skip_entry_o(skip_entry),
    .list_full_o (list_full),
    .invalid_o   (invalid),
    .dec_re_o    (dec_re),
    .dec_raddr_o (dec_raddr),
    .dec_rdata_i (decode_t'(dec_rdata)),
    .dec_we_o    (dec_we),
    .dec_waddr_o (dec_waddr),
    .dec_wdata_o (dec_wdata),
    .busy_o      (busy)
  );

  umt_ram_1r1w #(
    .WIDTH($bits(decode_t)),
    .DEPTH(DECODE_COUNT)
  ) u_dec_ram (
    .clk_i  (clk_i),
    .re_i   (dec_re),
    .raddr_i(dec_raddr),
    .rdata_o(dec_rdata),
    .we_i   (dec_we),
    .waddr_i(dec_waddr),
    .wdata_i(dec_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decodes_q <= '0;
    end else if (clear_i) begin
      decodes_q <= '0;
    end else if (new_decode) begin
      decodes_q <= decodes_q + 1'b1;
    end
  end

`include "umt_fv_reset.svh"

  // pairs as the enumeration delivers them: cells 0 and 1 in the two halves of the bank, aligned
  // first cces, descriptors in increasing order, a slot start only while the stage is empty.
  // A pbch pair has AL8, A = 32, no rntis and v 0 or 1, a pdcch pair v 0 and A 32 or 57, so
  // both modes meet on one A and a cell has at most eight classes.
  logic [DESC_W-1:0] last_desc_q;
  logic pair_legal;
  logic mode_legal;

  assign mode_legal = pair_i.entry.pbch ?
      (pair_i.entry.al == PBCH_AL && pair_i.entry.dci_size == A_W'(PBCH_A) &&
       pair_i.entry.rnti_mask == '0 && pair_i.entry.v < V_W'(2)) :
      (pair_i.entry.v == '0 &&
       (pair_i.entry.dci_size == A_W'(PBCH_A) || pair_i.entry.dci_size == A_W'(57)));

  assign pair_legal = (32'(pair_i.entry.cell_id) < NUM_CELLS) && (pair_i.entry.al <= AL16) &&
                      (32'(pair_i.entry.first_cce) < CCE_LIMIT) &&
                      ((32'(pair_i.entry.rnti_mask) >> RNTI_LIMIT) == 0) &&
                      ((pair_i.entry.first_cce & CCE_W'((1 << pair_i.entry.al) - 1)) == '0) &&
                      (32'(pair_i.entry.global_cce) ==
                       32'(pair_i.entry.cell_id) * (CCE_COUNT / 2) + 32'(pair_i.entry.first_cce)) &&
                      (32'(pair_i.entry.desc) < NUM_DESC) && (pair_i.entry.desc >= last_desc_q) &&
                      (pair_i.entry.cinit < CINIT_W'(2)) && mode_legal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_desc_q <= '0;
    end else if (clear_i) begin
      last_desc_q <= '0;
    end else if (take_i) begin
      last_desc_q <= pair_i.entry.desc;
    end
  end

  pair_legal_a : assume property (@(posedge clk_i) !rst_ni || !take_i || pair_legal);
  clear_alone_a : assume property (@(posedge clk_i) !rst_ni || !clear_i || (!take_i && !busy));

  // reference merge, two cycles behind the take, so that it decides with the stage; the
  // stage writes the decode one cycle later
  logic [1:0] ref_valid_q;
  sched_pair_t [1:0] ref_pair_q;
  sched_pair_t ref_pair;
  logic ref_take;
  logic ref_found;
  logic [TRACK_W-1:0] ref_index;
  decode_t want_word;
  logic keys_full;
  logic keys_overflow;
  logic look_found;
  decode_t look_word;
  logic p1_found;
  logic want_take_q;
  logic [TRACK_W-1:0] want_index_q;
  decode_t want_word_q;
  logic written_ok;
  logic decided_ok;

  assign ref_pair = ref_pair_q[1];
  assign ref_take = ref_valid_q[1] && (ref_pair.reason == SKIP_NONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_valid_q <= '0;
      ref_pair_q <= '0;
    end else begin
      ref_valid_q <= {ref_valid_q[0], take_i};
      ref_pair_q <= {ref_pair_q[0], pair_i};
    end
  end

  umt_fv_merge_ref #(
    .TRACK_DEPTH(TRACK_DEPTH)
  ) u_merge_ref (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (clear_i),
    .take_i      (ref_take),
    .entry_i     (ref_pair.entry),
    .look_i      (ref_pair_q[0].entry),
    .found_o     (ref_found),
    .index_o     (ref_index),
    .word_o      (want_word),
    .full_o      (keys_full),
    .overflow_o  (keys_overflow),
    .look_found_o(look_found),
    .look_word_o (look_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_take_q <= 1'b0;
      want_index_q <= '0;
      want_word_q <= '0;
    end else begin
      want_take_q <= ref_take;
      want_index_q <= ref_index;
      want_word_q <= want_word;
    end
  end

  // the decode written for a pair, and merged_o two cycles before that write
  assign written_ok = !want_take_q ||
                      (dec_we && dec_waddr == DEC_IDX_W'(want_index_q) && dec_wdata == want_word_q);
  assign p1_found = look_found ||
                    (ref_take && key_of(ref_pair.entry) == key_of(ref_pair_q[0].entry));
  assign decided_ok = !ref_valid_q[0] || (ref_pair_q[0].reason != SKIP_NONE) ||
                      (merged == p1_found && new_decode == !p1_found);

  // at most TRACK_DEPTH distinct keys per slot
  keys_bound_a : assume property (@(posedge clk_i) !rst_ni || !ref_take || ref_found || !keys_full);

  // properties, one expression each
  decided_a : assert property (@(posedge clk_i) !rst_ni || decided_ok);
  written_a : assert property (@(posedge clk_i) !rst_ni || written_ok);

  // reachability of the three forwarding paths and of a three-descriptor merge
  index_forward_r : cover property (@(posedge clk_i)
      rst_ni && merged && u_dut.index_fwd_q && u_dut.index_fwd_addr_q == u_dut.p1_addr_q);
  decode_forward_r : cover property (@(posedge clk_i)
      rst_ni && u_dut.p2_valid_q && u_dut.p2_hit_q && u_dut.p3_valid_q &&
      u_dut.p3_idx_q == u_dut.p2_idx_q);
  decode_forward_older_r : cover property (@(posedge clk_i)
      rst_ni && u_dut.p2_valid_q && u_dut.p2_hit_q && u_dut.dec_fwd_q &&
      u_dut.dec_fwd_idx_q == u_dut.p2_idx_q &&
      !(u_dut.p3_valid_q && u_dut.p3_idx_q == u_dut.p2_idx_q));
  pbch_pdcch_apart_r : cover property (@(posedge clk_i)
      rst_ni && new_decode && u_dut.p1_pair_q.entry.pbch && u_dut.p1_pair_q.entry.v != '0 &&
      u_dut.p1_word_valid != '0 && !u_dut.p1_word_valid[u_dut.p1_class_q]);
  three_descriptors_r : cover property (@(posedge clk_i)
      rst_ni && dec_we && dec_wdata.merge.desc_mask[0] && dec_wdata.merge.desc_mask[1] &&
      dec_wdata.merge.desc_mask[2]);

`ifndef FORMAL
  decided_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_valid_q[0] && ref_pair_q[0].reason == SKIP_NONE |-> decided_ok);
  written_c : assert property (@(posedge clk_i) disable iff (!rst_ni) want_take_q |-> written_ok);
`endif

  logic unused;
  assign unused = ^{pair_done, new_al, new_pbch, new_idx, list_full, invalid, skip_entry, keys_overflow,
                    look_word};

endmodule
