module umt_arb_check #(
    parameter int unsigned N = 5
) (
    input  logic clk_i,
    input  logic rst_ni,
    output int   errors_o,
    output int   grants_o
);

  logic [N-1:0] req;
  logic [N-1:0] gnt;
  logic advance;
  int unsigned next_index;

  umt_arb_rr #(
      .N(N)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(req),
      .gnt_o(gnt),
      .advance_i(advance)
  );

  // expected grant, first requester at or after next_index in cyclic order
  function automatic logic [N-1:0] expected_grant(logic [N-1:0] requests, int unsigned start);
    for (int unsigned offset = 0; offset < N; offset++) begin
      int unsigned index = (start + offset) % N;
      if (requests[index]) begin
        return N'(1) << index;
      end
    end
    return '0;
  endfunction

  always @(negedge clk_i) begin
    logic [N-1:0] requests;
    requests = N'($urandom);
    req <= requests;
    advance <= ($urandom_range(3) != 0) && (requests != '0);
  end

  initial begin
    errors_o = 0;
    grants_o = 0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_index = 0;
    end else begin
      if (gnt !== expected_grant(req, next_index)) begin
        errors_o++;
        $display("arbiter: req %b grant %b, expected %b", req, gnt, expected_grant(req, next_index
                 ));
      end
      if (advance && gnt != '0) begin
        grants_o++;
        for (int unsigned index = 0; index < N; index++) begin
          if (gnt[index]) begin
            next_index = (index + 1) % N;
          end
        end
      end
    end
  end

endmodule
