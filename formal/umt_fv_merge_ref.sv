module umt_fv_merge_ref
  import umt_pkg::*;
  import umt_sched_pkg::*;
  import umt_fv_pkg::*;
#(
  parameter int unsigned TRACK_DEPTH = 8,
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH + 1)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic clear_i,
  input logic take_i,
  input dec_entry_t entry_i,
  input dec_entry_t look_i,

  output logic found_o,
  output logic [TRACK_W-1:0] index_o,
  output decode_t word_o,
  output logic full_o,
  output logic overflow_o,
  output logic look_found_o,
  output decode_t look_word_o
);

  localparam int unsigned DESC_IDX_W = $clog2(NUM_DESC);

  cand_key_t [TRACK_DEPTH-1:0] key_q;
  decode_t [TRACK_DEPTH-1:0] word_q;
  logic [TRACK_W-1:0] count_q;
  logic overflow_q;

  assign full_o = (count_q == TRACK_W'(TRACK_DEPTH));
  assign overflow_o = overflow_q;

  // lookups
  always_comb begin
    found_o = 1'b0;
    index_o = count_q;
    look_found_o = 1'b0;
    look_word_o = '0;
    for (int i = 0; i < TRACK_DEPTH; i++) begin
      if (TRACK_W'(i) < count_q && key_q[i] == key_of(entry_i)) begin
        found_o = 1'b1;
        index_o = TRACK_W'(i);
      end
      if (TRACK_W'(i) < count_q && key_q[i] == key_of(look_i)) begin
        look_found_o = 1'b1;
        look_word_o = word_q[i];
      end
    end
  end

  // the decode word after this pair: a new key starts one, a known key adds its rntis
  always_comb begin
    word_o = '0;
    if (found_o) begin
      word_o = word_q[index_o];
      for (int r = 0; r < NUM_RNTI; r++) begin
        if (entry_i.rnti_mask[r]) begin
          if (!word_o.entry.rnti_mask[r]) begin
            word_o.merge.rnti_owner[r] = entry_i.desc;
          end else if (word_o.merge.rnti_owner[r] != entry_i.desc) begin
            word_o.merge.rnti_multi[r] = 1'b1;
          end
        end
      end
      word_o.entry.rnti_mask = word_o.entry.rnti_mask | entry_i.rnti_mask;
    end else begin
      word_o.entry = entry_i;
      word_o.merge.rnti_owner = {NUM_RNTI{entry_i.desc}};
    end
    word_o.merge.desc_mask[entry_i.desc[DESC_IDX_W-1:0]] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q <= '0;
      word_q <= '0;
      count_q <= '0;
      overflow_q <= 1'b0;
    end else if (clear_i) begin
      count_q <= '0;
      overflow_q <= 1'b0;
    end else if (take_i) begin
      if (found_o) begin
        word_q[index_o] <= word_o;
      end else if (!full_o) begin
        key_q[count_q] <= key_of(entry_i);
        word_q[count_q] <= word_o;
        count_q <= count_q + 1'b1;
      end else begin
        overflow_q <= 1'b1;
      end
    end
  end

endmodule
