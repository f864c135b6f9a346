module umt_scl_core_beta
  import umt_pkg::*;
#(
    localparam int unsigned LANE_W = 8
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             write_i,
    input  logic [   PATH_W-1:0]             write_path_i,
    input  logic [LIST_SIZE-1:0][LANE_W-1:0] write_beta_i,
    input  logic [LIST_SIZE-1:0][PATH_W-1:0] read_parent_i,
    input  logic [LIST_SIZE-1:0][RANK_W-1:0] read_rank_i,
    output logic [LIST_SIZE-1:0][LANE_W-1:0] read_beta_o
);
  `include "umt_assert.svh"

  logic [LIST_SIZE-1:0][LIST_SIZE-1:0][LANE_W-1:0] beta_q;
  logic [LIST_SIZE-1:0][LANE_W-1:0] read_beta_d, read_beta_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      if (write_i && write_path_i == PATH_W'(path)) begin
        beta_q[path] <= write_beta_i;
      end
    end
  end

  // survivor read by parent and rank
  //
  // The read is registered, and the sorter gives the parent and rank one cycle ahead of
  // its survivors, so no path runs from a port of the lane to read_beta_o.
  always_comb begin
    for (int unsigned path = 0; path < LIST_SIZE; path++) begin
      read_beta_d[path] = beta_q[read_parent_i[path]][read_rank_i[path]];
    end
  end

  always_ff @(posedge clk_i) begin
    read_beta_q <= read_beta_d;
  end

  assign read_beta_o = read_beta_q;

  `UMT_ASSERT(write_path_known, write_i |-> !$isunknown(write_path_i))

endmodule
