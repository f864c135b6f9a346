module umt_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flush_i,
    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  logic [  WIDTH-1:0] in_data_i,
    output logic               out_valid_o,
    input  logic               out_ready_i,
    output logic [  WIDTH-1:0] out_data_o,
    output logic [COUNT_W-1:0] count_o
);
  `include "umt_assert.svh"

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [PTR_W-1:0] write_ptr_d, write_ptr_q;
  logic [PTR_W-1:0] read_ptr_d, read_ptr_q;
  logic [COUNT_W-1:0] count_d, count_q;
  logic in_ready_d, in_ready_q;
  logic out_valid_d, out_valid_q;
  logic push, pop;

  assign push = in_valid_i && in_ready_q;
  assign pop  = out_valid_q && out_ready_i;

  // pointers and count
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d = read_ptr_q;
    count_d = count_q;

    if (push) begin
      write_ptr_d = (write_ptr_q == LAST_PTR) ? '0 : write_ptr_q + 1'b1;
    end
    if (pop) begin
      read_ptr_d = (read_ptr_q == LAST_PTR) ? '0 : read_ptr_q + 1'b1;
    end
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end

    if (flush_i) begin
      write_ptr_d = '0;
      read_ptr_d = '0;
      count_d = '0;
    end

    in_ready_d  = (count_d != FULL_COUNT);
    out_valid_d = (count_d != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      in_ready_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q <= read_ptr_d;
      count_q <= count_d;
      in_ready_q <= in_ready_d;
      out_valid_q <= out_valid_d;
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= in_data_i;
    end
  end

  assign in_ready_o = in_ready_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o = storage_q[read_ptr_q];
  assign count_o = count_q;

  `UMT_ASSERT_INIT(depth_nonzero, DEPTH >= 1)
  `UMT_ASSERT_INIT(width_nonzero, WIDTH >= 1)
  `UMT_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `UMT_ASSERT_KNOWN(out_ready_known, out_ready_i)
  `UMT_ASSERT_KNOWN(flush_known, flush_i)
  `UMT_ASSERT(no_push_when_full, push |-> count_q < FULL_COUNT)
  `UMT_ASSERT(no_pop_when_empty, pop |-> count_q != '0)
  if (FULL_COUNT != '1) begin : g_count_check
    `UMT_ASSERT(count_bound, count_q <= FULL_COUNT)
  end
  `UMT_ASSERT(not_ready_when_full, in_ready_q |-> (count_q != FULL_COUNT))
  `UMT_ASSERT(valid_matches_count, out_valid_q == (count_q != '0))
  if (DEPTH != (1 << PTR_W)) begin : g_pointer_check
    `UMT_ASSERT(pointers_in_range, (write_ptr_q <= LAST_PTR) && (read_ptr_q <= LAST_PTR))
  end
  `UMT_ASSERT_KNOWN(out_data_known, out_valid_q ? out_data_o : '0)
  `UMT_COVER(full_seen, count_q == FULL_COUNT)
  `UMT_COVER(push_and_pop, push && pop)

endmodule
