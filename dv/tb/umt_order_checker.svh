`ifndef UMT_ORDER_CHECKER_SVH
`define UMT_ORDER_CHECKER_SVH

// record order as written: sequence numbers, slot order, order within a slot, the
// slot-end counts and the pair accounting
class umt_order_checker;
  int unsigned errors;
  string first_error;
  int unsigned records_seen;
  int unsigned slots_closed;

  local bit seq_known;
  local int unsigned next_seq;
  local bit slot_open;
  local int unsigned open_slot;
  local bit last_known;
  local int unsigned last_closed;
  local int unsigned phase;
  local int unsigned counts[umt_pkg::rec_type_e];

  function new();
    reset();
  endfunction

  // sequence numbers restart at 0 after a reset of the block
  function void reset();
    seq_known = 1'b1;
    next_seq = 0;
    slot_open = 1'b0;
    last_known = 1'b0;
    phase = 0;
    clear_counts();
  endfunction

  local function void clear_counts();
    counts[umt_pkg::REC_DCI]   = 0;
    counts[umt_pkg::REC_DTX]   = 0;
    counts[umt_pkg::REC_SKIP]  = 0;
    counts[umt_pkg::REC_ABORT] = 0;
    counts[umt_pkg::REC_PBCH]  = 0;
  endfunction

  local function void fail(string text);
    errors++;
    if (first_error == "") first_error = text;
    $display("error: order: %s", text);
  endfunction

  // slot a follows slot b modulo 2^16
  static function bit slot_after(int unsigned a, int unsigned b);
    int unsigned distance = (a - b) % (1 << umt_pkg::SLOT_W);
    return distance != 0 && distance < (1 << (umt_pkg::SLOT_W - 1));
  endfunction

  function int unsigned expected_seq();
    return next_seq;
  endfunction

  // rec as the block sent it, in write order
  function void check(umt_pkg::rec_t rec);
    umt_pkg::rec_hdr_t hdr = rec[$bits(umt_pkg::rec_hdr_t)-1:0];
    int unsigned slot = hdr.slot;
    int unsigned rank;
    records_seen++;

    if (seq_known && hdr.seq != umt_pkg::SEQ_W'(next_seq))
      fail($sformatf("sequence number %0d, expected %0d", hdr.seq, next_seq));
    next_seq  = (int'(hdr.seq) + 1) % (1 << umt_pkg::SEQ_W);
    seq_known = 1'b1;

    if (!(hdr.rec_type inside {umt_pkg::REC_DCI, umt_pkg::REC_DTX, umt_pkg::REC_SKIP,
                               umt_pkg::REC_ABORT, umt_pkg::REC_SLOT_END, umt_pkg::REC_PBCH})) begin
      fail($sformatf("record %0d has type %0d", hdr.seq, hdr.rec_type));
      return;
    end

    // slot order
    if (!slot_open) begin
      if (last_known && !slot_after(slot, last_closed))
        fail($sformatf("record of slot %0d after slot %0d closed", slot, last_closed));
      slot_open = 1'b1;
      open_slot = slot;
      phase = 0;
      clear_counts();
    end else if (slot != open_slot) begin
      fail($sformatf("record of slot %0d while slot %0d is open", slot, open_slot));
      open_slot = slot;
      phase = 0;
      clear_counts();
    end

    // engine records, then skip, then abort, then slot end
    case (hdr.rec_type)
      umt_pkg::REC_DCI, umt_pkg::REC_DTX, umt_pkg::REC_PBCH: rank = 0;
      umt_pkg::REC_SKIP: rank = 1;
      umt_pkg::REC_ABORT: rank = 2;
      default: rank = 3;
    endcase
    if (rank < phase)
      fail($sformatf("slot %0d: %s record after a later kind", slot, hdr.rec_type.name()));
    phase = rank;

    if (hdr.rec_type != umt_pkg::REC_SLOT_END) begin
      counts[hdr.rec_type]++;
      return;
    end

    begin
      umt_pkg::rec_slot_end_t slot_end = umt_pkg::rec_slot_end_t'(rec);
      if (slot_end.dcis != 10'(counts[umt_pkg::REC_DCI]) ||
          slot_end.dtxs != 10'(counts[umt_pkg::REC_DTX]) ||
          slot_end.skips != 10'(counts[umt_pkg::REC_SKIP]) ||
          slot_end.aborts != 10'(counts[umt_pkg::REC_ABORT]) ||
          slot_end.pbchs != 10'(counts[umt_pkg::REC_PBCH]))
        fail($sformatf(
             "slot %0d end counts dci %0d dtx %0d skip %0d abort %0d pbch %0d, written %0d %0d %0d %0d %0d",
             slot,
             slot_end.dcis,
             slot_end.dtxs,
             slot_end.skips,
             slot_end.aborts,
             slot_end.pbchs,
             counts[umt_pkg::REC_DCI],
             counts[umt_pkg::REC_DTX],
             counts[umt_pkg::REC_SKIP],
             counts[umt_pkg::REC_ABORT],
             counts[umt_pkg::REC_PBCH]
             ));
      if (int'(slot_end.pairs) != int'(slot_end.decodes) + int'(slot_end.skips) + int'(slot_end.merged))
        fail($sformatf(
             "slot %0d end PAIRS %0d, but DECODES %0d + SKIPS %0d + MERGED %0d = %0d",
             slot,
             slot_end.pairs,
             slot_end.decodes,
             slot_end.skips,
             slot_end.merged,
             int'(slot_end.decodes) + int'(slot_end.skips) + int'(slot_end.merged)
             ));
      if (slot_end.flags[umt_pkg::SE_DEADLINE] != (counts[umt_pkg::REC_ABORT] != 0))
        fail($sformatf(
             "slot %0d end DEADLINE flag %0b with %0d aborts",
             slot,
             slot_end.flags[umt_pkg::SE_DEADLINE],
             counts[umt_pkg::REC_ABORT]
             ));
    end
    slot_open   = 1'b0;
    last_known  = 1'b1;
    last_closed = slot;
    slots_closed++;
  endfunction
endclass

`endif
