module umt_out
  import umt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic [NUM_ENGINES-1:0] eng_rec_valid_i,
  output logic [NUM_ENGINES-1:0] eng_rec_ready_o,
  input rec_t [NUM_ENGINES-1:0] eng_rec_i,
  input logic sched_rec_valid_i,
  output logic sched_rec_ready_o,
  input rec_t sched_rec_i,
  input slot_t cur_slot_i,
  input logic cur_slot_valid_i,

  input logic [AXI_ADDR_W-1:0] ring_base_i,
  input logic [4:0] ring_log2_i,
  input ring_idx_t ring_rd_idx_i,
  input logic ring_reset_i,

  output logic m_axi_awvalid_o,
  input logic m_axi_awready_i,
  output logic [AXI_ID_W-1:0] m_axi_awid_o,
  output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
  output logic [7:0] m_axi_awlen_o,
  output logic [2:0] m_axi_awsize_o,
  output logic [1:0] m_axi_awburst_o,
  output logic [3:0] m_axi_awcache_o,
  output logic [2:0] m_axi_awprot_o,
  output logic m_axi_wvalid_o,
  input logic m_axi_wready_i,
  output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
  output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
  output logic m_axi_wlast_o,
  input logic m_axi_bvalid_i,
  output logic m_axi_bready_o,
  input logic [AXI_ID_W-1:0] m_axi_bid_i,
  input logic [1:0] m_axi_bresp_i,

  output ring_idx_t wr_idx_o,
  output ring_idx_t issue_idx_o,
  output logic wr_err_o,
  output ring_idx_t wr_err_idx_o,
  output logic slot_end_o,
  output logic busy_o
);
  `include "umt_assert.svh"

  localparam int unsigned REC_DEPTH = 8;
  localparam int unsigned REC_COUNT_W = $clog2(REC_DEPTH + 1);
  localparam int unsigned MARK_W = $clog2(REC_DEPTH);
  localparam int unsigned BURST_DEPTH = 8;
  localparam int unsigned BURST_W = 3;
  localparam int unsigned RECS_PER_4K = 4096 / REC_BYTES;
  localparam int unsigned REC_ADDR_LSB = $clog2(REC_BYTES);
  localparam int unsigned PAGE_REC_W = $clog2(RECS_PER_4K);
  localparam int unsigned COUNT_FIELD_W = 10;
  localparam int unsigned HDR_W = $bits(rec_hdr_t);

  typedef struct packed {
    logic [BURST_W-1:0] records;
    logic has_slot_end;
    ring_idx_t first_idx;
  } burst_t;

  // source selection
  slot_t sched_slot;
  logic [NUM_ENGINES-1:0] eng_eligible;
  logic [NUM_ENGINES-1:0] eng_grant;
  logic take_engine;
  logic take_sched;
  logic merge_valid;
  rec_t merge_rec;
  rec_type_e merge_type;
  rec_t out_rec;
  logic rec_in_ready;

  // sequence and per-slot counts
  logic [SEQ_W-1:0] seq_q;
  logic [COUNT_FIELD_W-1:0] dci_count_q;
  logic [COUNT_FIELD_W-1:0] dtx_count_q;
  logic [COUNT_FIELD_W-1:0] pbch_count_q;

  // record buffer
  logic rec_valid;
  logic rec_pop;
  rec_t rec_head;
  logic [REC_COUNT_W-1:0] rec_count;

  // ring indices
  ring_idx_t issue_idx_q;
  ring_idx_t wr_idx_q;
  ring_idx_t rd_idx_q;
  ring_idx_t ring_size_q;
  logic [AXI_ADDR_W-1:REC_ADDR_LSB] ring_base_q;
  ring_idx_t unread;
  logic rd_idx_valid;
  ring_idx_t idx_mask;
  ring_idx_t ring_size;
  ring_idx_t pos_mask;
  ring_idx_t used;
  ring_idx_t free_space;
  ring_idx_t pos;
  ring_idx_t to_end;
  logic [PAGE_REC_W:0] to_page;
  logic [AXI_ADDR_W-1:0] burst_addr;

  // issue
  logic [REC_COUNT_W-1:0] w_pending_q;
  logic [REC_COUNT_W-1:0] unissued;
  logic [BURST_W-1:0] burst_records;
  logic slot_end_in_burst;
  logic aw_valid_q;
  logic [AXI_ADDR_W-1:0] aw_addr_q;
  logic [7:0] aw_len_q;
  logic aw_fire;
  logic [REC_DEPTH-1:0] slot_end_marks_q;

  // write data
  logic w_burst_valid;
  logic w_burst_ready;
  logic [BURST_W-1:0] w_burst_records;
  logic [BURST_W-1:0] w_sent_q;
  logic w_beat_q;
  logic w_fire;

  // responses
  burst_t b_head;
  logic b_valid;
  logic b_fire;
  burst_t aw_burst;
  logic b_in_ready;
  logic w_in_ready;
  logic [$clog2(BURST_DEPTH+1)-1:0] w_count;
  logic [$clog2(BURST_DEPTH+1)-1:0] b_count;

  function automatic rec_hdr_t rec_hdr(logic [HDR_W-1:0] bits);
    return rec_hdr_t'(bits);
  endfunction

  assign sched_slot = rec_hdr(sched_rec_i[HDR_W-1:0]).slot;

  // engine records of the open slot go first
  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (sched_rec_valid_i) begin
        eng_eligible[e] = eng_rec_valid_i[e] && (rec_hdr(eng_rec_i[e][HDR_W-1:0]).slot == sched_slot);
      end else begin
        eng_eligible[e] = eng_rec_valid_i[e] && cur_slot_valid_i &&
                          (rec_hdr(eng_rec_i[e][HDR_W-1:0]).slot == cur_slot_i);
      end
    end
  end

  umt_arb_rr #(
    .N(NUM_ENGINES)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (eng_eligible),
    .gnt_o    (eng_grant),
    .advance_i(take_engine)
  );

  assign take_engine = (eng_eligible != '0) && rec_in_ready;
  assign take_sched = (eng_eligible == '0) && sched_rec_valid_i && rec_in_ready;
  assign merge_valid = take_engine || take_sched;

  always_comb begin
    merge_rec = sched_rec_i;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (eng_grant[e]) begin
        merge_rec = eng_rec_i[e];
      end
    end
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_ready
    assign eng_rec_ready_o[e] = take_engine && eng_grant[e];
  end
  assign sched_rec_ready_o = take_sched;

  assign merge_type = rec_hdr(merge_rec[HDR_W-1:0]).rec_type;

  // sequence number and slot-end counts
  always_comb begin
    rec_slot_end_t slot_end_rec;
    slot_end_rec = rec_slot_end_t'(merge_rec);
    out_rec = merge_rec;
    out_rec[19:4] = seq_q;
    if (merge_type == REC_SLOT_END) begin
      slot_end_rec = rec_slot_end_t'(out_rec);
      slot_end_rec.dcis = dci_count_q;
      slot_end_rec.dtxs = dtx_count_q;
      slot_end_rec.pbchs = pbch_count_q;
      out_rec = rec_t'(slot_end_rec);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
      dci_count_q <= '0;
      dtx_count_q <= '0;
      pbch_count_q <= '0;
    end else if (merge_valid) begin
      seq_q <= seq_q + 1'b1;
      case (merge_type)
        REC_DCI: dci_count_q <= dci_count_q + 1'b1;
        REC_DTX: dtx_count_q <= dtx_count_q + 1'b1;
        REC_PBCH: pbch_count_q <= pbch_count_q + 1'b1;
        REC_SLOT_END: begin
          dci_count_q <= '0;
          dtx_count_q <= '0;
          pbch_count_q <= '0;
        end
        default: ;
      endcase
    end
  end

  umt_fifo #(
    .WIDTH(REC_W),
    .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (merge_valid),
    .in_ready_o (rec_in_ready),
    .in_data_i  (out_rec),
    .out_valid_o(rec_valid),
    .out_ready_i(rec_pop),
    .out_data_o (rec_head),
    .count_o    (rec_count)
  );

  // slot-end marks follow the buffer, newest record in the top bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_end_marks_q <= '0;
    end else begin
      logic [REC_DEPTH-1:0] marks;
      marks = slot_end_marks_q;
      if (rec_pop) begin
        marks = marks >> 1;
      end
      if (merge_valid) begin
        marks[MARK_W'(rec_count - REC_COUNT_W'(rec_pop))] = (merge_type == REC_SLOT_END);
      end
      slot_end_marks_q <= marks;
    end
  end

  // The read index and the ring geometry are registered at the ports to keep the
  // free-space decision off the register block's paths, so a new read index frees space
  // one cycle later. The geometry changes only with a ring reset, while the writer is idle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_idx_q <= '0;
      ring_size_q <= '0;
      ring_base_q <= '0;
    end else begin
      rd_idx_q <= ring_reset_i ? '0 : ring_rd_idx_i;
      ring_size_q <= ring_idx_t'(1) << ring_log2_i;
      ring_base_q <= ring_base_i[AXI_ADDR_W-1:REC_ADDR_LSB];
    end
  end

  // ring geometry
  assign ring_size = ring_size_q;
  assign pos_mask = ring_size - 1'b1;
  assign idx_mask = (ring_size << 1) - 1'b1;
  assign used = (issue_idx_q - rd_idx_q) & idx_mask;

  // a read index ahead of the write index is a firmware error and stops the writer
  assign unread = (wr_idx_q - rd_idx_q) & idx_mask;
  assign rd_idx_valid = (unread <= ring_size) && (used <= ring_size);
  assign free_space = (!rd_idx_valid || used >= ring_size) ? '0 : ring_size - used;
  assign pos = issue_idx_q & pos_mask;
  assign to_end = ring_size - pos;
  assign burst_addr = {ring_base_q, REC_ADDR_LSB'(0)} +
                      (AXI_ADDR_W'(pos) << REC_ADDR_LSB);
  assign to_page = (PAGE_REC_W + 1)'(RECS_PER_4K) -
                   (PAGE_REC_W + 1)'(burst_addr[REC_ADDR_LSB+:PAGE_REC_W]);

  assign unissued = rec_count - w_pending_q;

  // burst size: the smallest of the limits, each at most four records
  always_comb begin
    logic [BURST_W-1:0] limit;
    limit = BURST_W'(MAX_BURST_RECS);
    if (unissued < REC_COUNT_W'(limit)) limit = BURST_W'(unissued);
    if (free_space < ring_idx_t'(limit)) limit = BURST_W'(free_space);
    if (to_end < ring_idx_t'(limit)) limit = BURST_W'(to_end);
    if (to_page < (PAGE_REC_W + 1)'(limit)) limit = BURST_W'(to_page);
    burst_records = limit;
  end

  always_comb begin
    slot_end_in_burst = 1'b0;
    for (int r = 0; r < MAX_BURST_RECS; r++) begin
      if ((BURST_W'(r) < burst_records) && (REC_COUNT_W'(r) + w_pending_q < REC_COUNT_W'(REC_DEPTH))) begin
        slot_end_in_burst |= slot_end_marks_q[MARK_W'(REC_COUNT_W'(r) + w_pending_q)];
      end
    end
  end

  assign aw_burst = '{records: burst_records, has_slot_end: slot_end_in_burst, first_idx: issue_idx_q};
  assign aw_fire = !aw_valid_q && (burst_records != '0) && w_in_ready && b_in_ready && !ring_reset_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_addr_q <= '0;
      aw_len_q <= '0;
    end else if (aw_fire) begin
      aw_valid_q <= 1'b1;
      aw_addr_q <= burst_addr;
      aw_len_q <= 8'((2 * burst_records) - 1);
    end else if (m_axi_awready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_idx_q <= '0;
      w_pending_q <= '0;
    end else if (ring_reset_i) begin
      issue_idx_q <= '0;
      w_pending_q <= '0;
    end else begin
      if (aw_fire) begin
        issue_idx_q <= (issue_idx_q + ring_idx_t'(burst_records)) & idx_mask;
      end
      w_pending_q <= w_pending_q + (aw_fire ? REC_COUNT_W'(burst_records) : '0) - REC_COUNT_W'(rec_pop);
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awaddr_o = aw_addr_q;
  assign m_axi_awlen_o = aw_len_q;
  assign m_axi_awid_o = '0;
  assign m_axi_awsize_o = 3'd4;
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o = 3'b000;

  // write data follows the issued bursts
  umt_fifo #(
    .WIDTH(BURST_W),
    .DEPTH(BURST_DEPTH)
  ) u_w_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (aw_fire),
    .in_ready_o (w_in_ready),
    .in_data_i  (burst_records),
    .out_valid_o(w_burst_valid),
    .out_ready_i(w_burst_ready),
    .out_data_o (w_burst_records),
    .count_o    (w_count)
  );

  assign m_axi_wvalid_o = w_burst_valid && rec_valid;
  assign m_axi_wdata_o = w_beat_q ? rec_head[REC_W-1:AXI_DATA_W] : rec_head[AXI_DATA_W-1:0];
  assign m_axi_wstrb_o = '1;
  assign m_axi_wlast_o = w_beat_q && (w_sent_q == w_burst_records - 1'b1);
  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;
  assign rec_pop = w_fire && w_beat_q;
  assign w_burst_ready = w_fire && m_axi_wlast_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= 1'b0;
      w_sent_q <= '0;
    end else if (w_fire) begin
      w_beat_q <= !w_beat_q;
      if (m_axi_wlast_o) begin
        w_sent_q <= '0;
      end else if (w_beat_q) begin
        w_sent_q <= w_sent_q + 1'b1;
      end
    end
  end

  // write responses in order
  umt_fifo #(
    .WIDTH($bits(burst_t)),
    .DEPTH(BURST_DEPTH)
  ) u_b_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (aw_fire),
    .in_ready_o (b_in_ready),
    .in_data_i  (aw_burst),
    .out_valid_o(b_valid),
    .out_ready_i(b_fire),
    .out_data_o (b_head),
    .count_o    (b_count)
  );

  assign m_axi_bready_o = b_valid;
  assign b_fire = m_axi_bvalid_i && b_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_idx_q <= '0;
      wr_err_o <= 1'b0;
      wr_err_idx_o <= '0;
      slot_end_o <= 1'b0;
    end else begin
      wr_err_o <= 1'b0;
      slot_end_o <= 1'b0;
      if (ring_reset_i) begin
        wr_idx_q <= '0;
      end else if (b_fire) begin
        wr_idx_q <= (wr_idx_q + ring_idx_t'(b_head.records)) & idx_mask;
        slot_end_o <= b_head.has_slot_end;
        if (m_axi_bresp_i[1]) begin
          wr_err_o <= 1'b1;
          wr_err_idx_o <= b_head.first_idx;
        end
      end
    end
  end

  // ids are fixed and exokay counts as okay
  logic unused_inputs;
  assign unused_inputs = ^{m_axi_bid_i, m_axi_bresp_i[0], ring_base_i[REC_ADDR_LSB-1:0], w_count, b_count};

  assign wr_idx_o = wr_idx_q;
  assign issue_idx_o = issue_idx_q;
  assign busy_o = rec_valid || aw_valid_q || b_valid || w_burst_valid;

  `UMT_ASSERT(aw_stable, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable(m_axi_awaddr_o) && $stable(m_axi_awlen_o))
  `UMT_ASSERT(w_stable, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable(m_axi_wdata_o) && $stable(m_axi_wlast_o))
  `UMT_ASSERT(burst_in_page, m_axi_awvalid_o |-> (m_axi_awaddr_o[11:0] + {m_axi_awlen_o, 4'h0}) < 13'h1000)
  `UMT_ASSERT(burst_nonzero, aw_fire |-> burst_records != '0 && burst_records <= BURST_W'(MAX_BURST_RECS))
  `UMT_ASSERT(issue_within_free_space, aw_fire |-> ring_idx_t'(burst_records) <= free_space)
  `UMT_ASSERT(pending_bound, w_pending_q <= rec_count)
  `UMT_ASSERT(response_expected, m_axi_bvalid_i |-> b_valid)
  `UMT_ASSERT(one_source, !(take_engine && take_sched))
  `UMT_ASSERT(engine_record_type, take_engine |-> merge_type inside {REC_DCI, REC_DTX, REC_PBCH})
  `UMT_ASSERT(sched_record_type, take_sched |-> merge_type inside {REC_SKIP, REC_ABORT, REC_SLOT_END})
  `UMT_ASSERT_KNOWN(awvalid_known, m_axi_awvalid_o)
  `UMT_ASSERT_KNOWN(wvalid_known, m_axi_wvalid_o)
  `UMT_ASSERT(no_issue_on_bad_read_index, aw_fire |-> rd_idx_valid)
  `UMT_COVER(ring_full_seen, used == ring_size)
  `UMT_COVER(read_index_error_seen, !rd_idx_valid)
  `UMT_COVER(long_burst_seen, aw_fire && burst_records == BURST_W'(MAX_BURST_RECS))

endmodule
