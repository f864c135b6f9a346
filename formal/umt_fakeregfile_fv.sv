// Proof model of the register-file macro, read in place of umt_fakeregfile_model. It keeps
// the first ENTRIES addresses written and returns free data for any other address, which
// allows every behaviour of the full macro and more.
module umt_fakeregfile_model #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned ENTRIES = 8,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in,
    // left unconnected, so the proof flow drives it freely in every cycle
    input  logic [ WIDTH-1:0] free_in
);

  logic [ENTRIES-1:0] used_q = '0;
  logic [ENTRIES-1:0][ADDR_W-1:0] tag_q;
  logic [ENTRIES-1:0][WIDTH-1:0] word_q;
  logic [WIDTH-1:0] read_word;
  logic write_hit;
  logic [$clog2(ENTRIES+1)-1:0] write_slot;
  logic free_any;
  logic [$clog2(ENTRIES+1)-1:0] free_slot;

  always_comb begin
    write_hit = 1'b0;
    write_slot = '0;
    free_any = 1'b0;
    free_slot = '0;
    read_word = free_in;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (used_q[i] && tag_q[i] == waddr_in) begin
        write_hit = 1'b1;
        write_slot = i[$clog2(ENTRIES+1)-1:0];
      end
      if (!used_q[i]) begin
        free_any = 1'b1;
        free_slot = i[$clog2(ENTRIES+1)-1:0];
      end
      if (used_q[i] && tag_q[i] == raddr_in) begin
        read_word = word_q[i];
      end
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      if (write_hit) begin
        word_q[write_slot] <= (wdata_in & wmask_in) | (word_q[write_slot] & ~wmask_in);
      end else if (free_any) begin
        used_q[free_slot] <= 1'b1;
        tag_q[free_slot] <= waddr_in;
        word_q[free_slot] <= (wdata_in & wmask_in) | (free_in & ~wmask_in);
      end
    end
  end

  // a read of the word being written returns the old word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= read_word;
    end
  end

endmodule
