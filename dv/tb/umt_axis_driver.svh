`ifndef UMT_AXIS_DRIVER_SVH
`define UMT_AXIS_DRIVER_SVH

typedef logic [umt_pkg::BEAT_W-1:0] umt_beat_t;

class umt_axis_driver;
  virtual umt_axis_if vif;

  // idle cycles between blocks and tvalid drops inside a block, in percent
  int unsigned max_gap = 3;
  int unsigned drop_percent = 10;
  int unsigned max_drop = 2;
  // junk in tuser on beats after the first, which the port must ignore
  bit junk_user = 1'b1;

  int unsigned beats_sent;
  bit aborted;

  // beats of a block cut short, kept for finish_block
  local umt_beat_t held_beats[$];

  function new(virtual umt_axis_if bus);
    vif = bus;
  endfunction

  task automatic init();
    vif.tvalid <= 1'b0;
    vif.tdata  <= '0;
    vif.tuser  <= '0;
    vif.tlast  <= 1'b0;
  endtask

  // sixteen llrs per beat, lane 0 in the low byte, partial last beat zero filled
  static function void pack(const ref byte llrs[$], ref umt_beat_t beats[$]);
    umt_beat_t beat;
    beats.delete();
    beat = '0;
    foreach (llrs[i]) begin
      beat[(i%umt_pkg::BEAT_LLRS)*8+:8] = llrs[i];
      if (i % umt_pkg::BEAT_LLRS == umt_pkg::BEAT_LLRS - 1) begin
        beats.push_back(beat);
        beat = '0;
      end
    end
    if (llrs.size() % umt_pkg::BEAT_LLRS != 0) beats.push_back(beat);
  endfunction

  // one beat, held until accepted; returns 0 when reset cut in
  task automatic send_beat(umt_beat_t data, logic [3:0] user, bit last, output bit ok);
    ok = 1'b1;
    if (drop_percent != 0 && $urandom_range(99, 0) < drop_percent) begin
      repeat ($urandom_range(
          max_drop, 1
      )) begin
        @(posedge vif.clk or negedge vif.rst_n);
        if (!vif.rst_n) begin
          ok = 1'b0;
          return;
        end
      end
    end
    vif.tvalid <= 1'b1;
    vif.tdata  <= data;
    vif.tuser  <= user;
    vif.tlast  <= last;
    do begin
      @(posedge vif.clk or negedge vif.rst_n);
      if (!vif.rst_n) begin
        ok = 1'b0;
        break;
      end
    end while (!vif.tready);
    if (ok) beats_sent++;
    vif.tvalid <= 1'b0;
    vif.tdata  <= 'x;
    vif.tuser  <= 'x;
    vif.tlast  <= 1'bx;
  endtask

  // beats with framing; cut_beats > 0 stops after that many and leaves the block open
  task automatic send_beats(int unsigned cell_id, const ref umt_beat_t beats[$],
                            input bit start = 1'b1, input int unsigned cut_beats = 0);
    bit ok;
    int unsigned count;
    aborted = 1'b0;
    wait (vif.rst_n);
    repeat ($urandom_range(max_gap, 0)) @(posedge vif.clk);
    count = (cut_beats != 0 && cut_beats < beats.size()) ? cut_beats : beats.size();
    for (int unsigned i = 0; i < count; i++) begin
      logic [3:0] user;
      user = junk_user ? {3'($urandom), 1'b0} : 4'b0;
      if (i == 0) user = {3'(cell_id), start};
      send_beat(beats[i], user, (i == beats.size() - 1), ok);
      if (!ok) begin
        init();
        aborted = 1'b1;
        return;
      end
    end
    held_beats.delete();
    if (count < beats.size()) begin
      for (int unsigned i = count; i < beats.size(); i++) held_beats.push_back(beats[i]);
    end
  endtask

  task automatic send_block(int unsigned cell_id, const ref byte llrs[$],
                            input int unsigned cut_beats = 0);
    umt_beat_t beats[$];
    pack(llrs, beats);
    send_beats(cell_id, beats, 1'b1, cut_beats);
  endtask

  // rest of a block left open by cut_beats, ending with tlast
  task automatic finish_block();
    bit ok;
    aborted = 1'b0;
    foreach (held_beats[i]) begin
      logic [3:0] user;
      user = junk_user ? {3'($urandom), 1'b0} : 4'b0;
      send_beat(held_beats[i], user, (i == held_beats.size() - 1), ok);
      if (!ok) begin
        init();
        aborted = 1'b1;
        break;
      end
    end
    held_beats.delete();
  endtask

  function bit block_open();
    return held_beats.size() != 0;
  endfunction

  // malformed traffic

  // beats that no start-of-block opened
  task automatic send_orphan_beats(int unsigned count);
    umt_beat_t beats[$];
    repeat (count) beats.push_back({$urandom, $urandom, $urandom, $urandom});
    send_beats(0, beats, 1'b0);
  endtask

  // a block of random llrs with more cces than the cell has
  task automatic send_long_block(int unsigned cell_id, int unsigned num_cce,
                                 int unsigned extra_cce);
    byte llrs[$];
    repeat ((num_cce + extra_cce) * umt_pkg::LLRS_PER_CCE) llrs.push_back(byte'($urandom));
    send_block(cell_id, llrs);
  endtask

  // a block for a cell index without a configured coreset
  task automatic send_unconfigured(int unsigned cell_id, int unsigned num_cce);
    byte llrs[$];
    repeat (num_cce * umt_pkg::LLRS_PER_CCE) llrs.push_back(byte'($urandom));
    send_block(cell_id, llrs);
  endtask
endclass

`endif
