module umt_ram_check #(
    parameter bit TWO_PORT = 1'b0,
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 64
) (
    input  logic clk_i,
    output int   errors_o,
    output int   reads_o
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic req;
  logic we;
  logic re;
  logic [ADDR_W-1:0] addr;
  logic [ADDR_W-1:0] raddr;
  logic [ADDR_W-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit expect_valid;
  logic [WIDTH-1:0] expected;

  if (TWO_PORT) begin : g_1r1w
    umt_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk_i(clk_i),
        .re_i(re),
        .raddr_i(raddr),
        .rdata_o(rdata),
        .we_i(we),
        .waddr_i(waddr),
        .wdata_i(wdata)
    );
  end else begin : g_1p
    umt_ram_1p #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk_i(clk_i),
        .req_i(req),
        .we_i(we),
        .addr_i(addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  always @(negedge clk_i) begin
    logic [ADDR_W-1:0] write_address;
    write_address = ADDR_W'($urandom_range(DEPTH - 1));
    req <= ($urandom_range(3) != 0);
    we <= ($urandom_range(1) != 0);
    re <= ($urandom_range(3) != 0);
    addr <= ADDR_W'($urandom_range(DEPTH - 1));
    waddr <= write_address;
    // reads of the word being written, to check that the old word is returned
    raddr <= ($urandom_range(3) == 0) ? write_address : ADDR_W'($urandom_range(DEPTH - 1));
    wdata <= random_word();
  end

  initial begin
    errors_o = 0;
    reads_o = 0;
    expect_valid = 1'b0;
    req = 1'b0;
    re = 1'b0;
    we = 1'b0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      written[index] = 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (expect_valid) begin
      reads_o++;
      if (rdata !== expected) begin
        errors_o++;
        $display("ram %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end
    expect_valid = 1'b0;

    if (TWO_PORT) begin
      if (re && written[raddr]) begin
        expect_valid = 1'b1;
        expected = model[raddr];
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
    end else if (req) begin
      if (we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (written[addr]) begin
        expect_valid = 1'b1;
        expected = model[addr];
      end
    end
  end

endmodule
