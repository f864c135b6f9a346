module umt_fifo_check #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 4
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  int   phase_i,
    output int   errors_o,
    output int   pops_o
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic flush;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  logic [WIDTH-1:0] model[$];
  bit reset_released;

  umt_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush),
      .in_valid_i(in_valid),
      .in_ready_o(in_ready),
      .in_data_i(in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o(out_data),
      .count_o(count)
  );

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // stimulus, with producer and consumer rates that change by phase
  always @(negedge clk_i) begin
    int unsigned push_rate;
    int unsigned pop_rate;
    case (phase_i % 4)
      0: begin
        push_rate = 90;
        pop_rate  = 20;
      end
      1: begin
        push_rate = 20;
        pop_rate  = 90;
      end
      2: begin
        push_rate = 100;
        pop_rate  = 100;
      end
      default: begin
        push_rate = 50;
        pop_rate  = 50;
      end
    endcase
    in_valid <= chance(push_rate);
    in_data <= WIDTH'({$urandom, $urandom});
    out_ready <= chance(pop_rate);
    flush <= chance(1);
  end

  initial begin
    errors_o = 0;
    pops_o   = 0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model.delete();
      reset_released = 1'b1;
    end else begin
      // in_ready_o is a register reset low, so it rises one cycle after reset
      if (out_valid !== (model.size() != 0) ||
          in_ready !== (model.size() < DEPTH && !reset_released) ||
          count !== COUNT_W'(model.size())) begin
        errors_o++;
        $display("fifo %0d: status valid %b ready %b count %0d, model holds %0d", DEPTH, out_valid,
                 in_ready, count, model.size());
      end
      if (out_valid && out_ready) begin
        pops_o++;
        if (model.size() == 0) begin
          errors_o++;
          $display("fifo %0d: pop from an empty model", DEPTH);
        end else if (out_data !== model[0]) begin
          errors_o++;
          $display("fifo %0d: popped %h, expected %h", DEPTH, out_data, model[0]);
          void'(model.pop_front());
        end else begin
          void'(model.pop_front());
        end
      end
      if (in_valid && in_ready && !flush) begin
        model.push_back(in_data);
      end
      if (flush) begin
        model.delete();
      end
      reset_released = 1'b0;
    end
  end

  // outputs low during reset
  always @(posedge clk_i) begin
    if (!rst_ni && (in_ready || out_valid)) begin
      errors_o++;
      $display("fifo %0d: ready or valid high in reset", DEPTH);
    end
  end

endmodule
