module umt_arb_rr #(
    parameter int unsigned N = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    output logic [N-1:0] gnt_o,
    input  logic         advance_i
);
  `include "umt_assert.svh"

  // mask_q marks the requesters that rank ahead of the wrap, above the last grant
  logic [N-1:0] mask_d, mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  assign masked_req = req_i & mask_q;

  // lowest set bit
  assign masked_gnt = masked_req & (~masked_req + 1'b1);
  assign plain_gnt = req_i & (~req_i + 1'b1);

  assign gnt_o = (masked_req != '0) ? masked_gnt : plain_gnt;

  // positions strictly above the grant
  assign mask_d = ~(gnt_o | (gnt_o - 1'b1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && (req_i != '0)) begin
      mask_q <= mask_d;
    end
  end

  `UMT_ASSERT_INIT(n_nonzero, N >= 1)
  `UMT_ASSERT_KNOWN(req_known, req_i)
  `UMT_ASSERT_KNOWN(advance_known, advance_i)
  `UMT_ASSERT(grant_onehot, $onehot0(gnt_o))
  `UMT_ASSERT(grant_to_requester, (gnt_o & ~req_i) == '0)
  `UMT_ASSERT(grant_when_requested, (req_i != '0) |-> (gnt_o != '0))
  `UMT_ASSERT(advance_with_grant, advance_i |-> (gnt_o != '0))
  `UMT_COVER(wrap_seen, advance_i && gnt_o[N-1] && (req_i[0]))

endmodule
