module umt_nodes_least
  import umt_pkg::*;
#(
    parameter  int unsigned KEY_W   = 14,
    parameter  int unsigned SIDE_W  = 1,
    localparam int unsigned LEAST   = 8,
    localparam int unsigned LATENCY = 7
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     abort_i,
    input  logic                                     valid_i,
    input  logic [NODE_MAX_R1-1:0][       KEY_W-1:0] key_i,
    input  logic [     SIDE_W-1:0]                   side_i,
    output logic                                     valid_o,
    output logic [      LEAST-1:0][       KEY_W-1:0] least_o,
    output logic [     SIDE_W-1:0]                   side_o
);
  `include "umt_assert.svh"

  localparam int unsigned GROUP = 8;

  typedef logic [NODE_MAX_R1-1:0][KEY_W-1:0] key_array_t;

  `UMT_ASSERT_INIT(network_size, NODE_MAX_R1 == 32)

  function automatic key_array_t exchange(key_array_t keys, int unsigned low, int unsigned high);
    key_array_t result;
    result = keys;
    if (keys[low] > keys[high]) begin
      result[low]  = keys[high];
      result[high] = keys[low];
    end
    return result;
  endfunction

  // One level of the network. Levels 1 to 6 sort each group of eight (odd-even merge
  // sort), level 7 keeps the eight smallest of groups 0 and 1 in group 0 and of groups 2
  // and 3 in group 2 as bitonic sequences, levels 8 to 10 sort them, level 11 keeps the
  // eight smallest of both in group 0 and levels 12 to 14 sort it.
  function automatic key_array_t network_level(key_array_t keys, int unsigned level);
    key_array_t result;
    int unsigned base;
    result = keys;
    case (level)
      1, 2, 3, 4, 5, 6: begin
        for (int unsigned group = 0; group < 4; group++) begin
          base = group * GROUP;
          case (level)
            1: begin
              for (int unsigned index = 0; index < GROUP; index += 2) begin
                result = exchange(result, base + index, base + index + 1);
              end
            end
            2: begin
              result = exchange(result, base + 0, base + 2);
              result = exchange(result, base + 1, base + 3);
              result = exchange(result, base + 4, base + 6);
              result = exchange(result, base + 5, base + 7);
            end
            3: begin
              result = exchange(result, base + 1, base + 2);
              result = exchange(result, base + 5, base + 6);
            end
            4: begin
              for (int unsigned index = 0; index < 4; index++) begin
                result = exchange(result, base + index, base + index + 4);
              end
            end
            5: begin
              result = exchange(result, base + 2, base + 4);
              result = exchange(result, base + 3, base + 5);
            end
            default: begin
              result = exchange(result, base + 1, base + 2);
              result = exchange(result, base + 3, base + 4);
              result = exchange(result, base + 5, base + 6);
            end
          endcase
        end
      end
      7: begin
        for (int unsigned index = 0; index < GROUP; index++) begin
          result = exchange(result, index, 2 * GROUP - 1 - index);
          result = exchange(result, 2 * GROUP + index, 4 * GROUP - 1 - index);
        end
      end
      8, 9, 10: begin
        for (int unsigned index = 0; index < GROUP; index++) begin
          if ((index & (GROUP >> (level - 7))) == 0) begin
            result = exchange(result, index, index + (GROUP >> (level - 7)));
            result = exchange(result, 2 * GROUP + index, 2 * GROUP + index + (GROUP >> (level - 7)));
          end
        end
      end
      11: begin
        for (int unsigned index = 0; index < GROUP; index++) begin
          result = exchange(result, index, 3 * GROUP - 1 - index);
        end
      end
      default: begin
        for (int unsigned index = 0; index < GROUP; index++) begin
          if ((index & (GROUP >> (level - 11))) == 0) begin
            result = exchange(result, index, index + (GROUP >> (level - 11)));
          end
        end
      end
    endcase
    return result;
  endfunction

  // two levels per cycle
  key_array_t keys_1_q;
  key_array_t keys_3_q;
  key_array_t keys_5_q;
  key_array_t keys_7_q;
  key_array_t keys_9_q;
  key_array_t keys_11_q;
  key_array_t keys_13_q;
  logic [LATENCY-1:0][SIDE_W-1:0] side_q;
  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk_i) begin
    keys_1_q  <= network_level(key_i, 1);
    keys_3_q  <= network_level(network_level(keys_1_q, 2), 3);
    keys_5_q  <= network_level(network_level(keys_3_q, 4), 5);
    keys_7_q  <= network_level(network_level(keys_5_q, 6), 7);
    keys_9_q  <= network_level(network_level(keys_7_q, 8), 9);
    keys_11_q <= network_level(network_level(keys_9_q, 10), 11);
    keys_13_q <= network_level(network_level(keys_11_q, 12), 13);
    side_q    <= {side_q[LATENCY-2:0], side_i};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (abort_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], valid_i};
    end
  end

  // level 14 on group 0 alone
  always_comb begin
    for (int unsigned index = 0; index < LEAST; index += 2) begin
      if (keys_13_q[index] > keys_13_q[index+1]) begin
        least_o[index]   = keys_13_q[index+1];
        least_o[index+1] = keys_13_q[index];
      end else begin
        least_o[index]   = keys_13_q[index];
        least_o[index+1] = keys_13_q[index+1];
      end
    end
  end

  assign side_o  = side_q[LATENCY-1];
  assign valid_o = valid_q[LATENCY-1];

  for (genvar rank = 1; rank < LEAST; rank++) begin : gen_check
    `UMT_ASSERT(least_sorted, valid_o |-> least_o[rank-1] < least_o[rank])
  end

endmodule
