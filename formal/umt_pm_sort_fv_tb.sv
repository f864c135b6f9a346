module umt_pm_sort_fv_tb
  import umt_pkg::*;
#(
    parameter  int unsigned PATH_COUNT  = LIST_SIZE,
    parameter  int unsigned METRIC_BITS = PM_W,
    localparam int unsigned INDEX_W     = $clog2(PATH_COUNT)
);

  localparam int unsigned CYCLES = 20000;

  typedef logic [METRIC_BITS-1:0] sort_pm_t;

  localparam sort_pm_t PM_MAX = '1;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic in_valid_i;
  logic [PATH_COUNT-1:0] parent_active_i;
  sort_pm_t [PATH_COUNT-1:0] parent_metric_i;
  logic [PATH_COUNT-1:0][PATH_COUNT-1:0] prop_valid_i;
  sort_pm_t [PATH_COUNT-1:0][PATH_COUNT-1:0] prop_penalty_i;
  logic [PATH_COUNT-1:0][PATH_COUNT-1:0][INDEX_W-1:0] prop_rank_i;

  umt_pm_sort_fv #(
      .PATH_COUNT (PATH_COUNT),
      .METRIC_BITS(METRIC_BITS)
  ) u_fv (
      .*
  );

  always #1 clk_i = !clk_i;

  // metrics drawn from a few ranges so that ties and saturation are common
  function automatic sort_pm_t draw_metric(int unsigned style);
    case (style)
      0: return sort_pm_t'($urandom_range(0, 3));
      1: return sort_pm_t'($urandom_range(0, 40));
      2: return PM_MAX - sort_pm_t'($urandom_range(0, 35));
      3: begin
        if ($urandom_range(0, 1) == 0) begin
          return sort_pm_t'($urandom_range(0, 8));
        end
        return PM_MAX - sort_pm_t'($urandom_range(0, 7));
      end
      default: return sort_pm_t'($urandom);
    endcase
  endfunction

  task automatic draw_request();
    int unsigned style;
    int unsigned count;
    sort_pm_t penalty[PATH_COUNT];
    logic [INDEX_W-1:0] rank[PATH_COUNT];
    sort_pm_t swap_penalty;
    logic [INDEX_W-1:0] swap_rank;

    style = $urandom_range(0, 4);
    in_valid_i = ($urandom_range(0, 7) != 0);
    for (int path = 0; path < PATH_COUNT; path++) begin
      parent_active_i[path] = ($urandom_range(0, 3) != 0);
      parent_metric_i[path] = draw_metric(style);

      // a sorted list of unique ranks, cut to a random length
      for (int entry = 0; entry < PATH_COUNT; entry++) begin
        penalty[entry] = draw_metric(style);
        rank[entry] = INDEX_W'(entry);
      end
      for (int entry = PATH_COUNT - 1; entry > 0; entry--) begin
        int unsigned pick;
        pick = $urandom_range(0, entry);
        swap_rank = rank[entry];
        rank[entry] = rank[pick];
        rank[pick] = swap_rank;
      end
      for (int pass = 0; pass < PATH_COUNT; pass++) begin
        for (int entry = 1; entry < PATH_COUNT; entry++) begin
          if ({penalty[entry-1], rank[entry-1]} > {penalty[entry], rank[entry]}) begin
            swap_penalty = penalty[entry];
            penalty[entry] = penalty[entry-1];
            penalty[entry-1] = swap_penalty;
            swap_rank = rank[entry];
            rank[entry] = rank[entry-1];
            rank[entry-1] = swap_rank;
          end
        end
      end
      count = ($urandom_range(0, 2) == 0) ? $urandom_range(0, PATH_COUNT) : PATH_COUNT;
      for (int entry = 0; entry < PATH_COUNT; entry++) begin
        prop_valid_i[path][entry] = (entry < count);
        prop_penalty_i[path][entry] = penalty[entry];
        prop_rank_i[path][entry] = rank[entry];
      end
    end
  endtask

  initial begin
    in_valid_i = 1'b0;
    parent_active_i = '0;
    parent_metric_i = '0;
    prop_valid_i = '0;
    prop_penalty_i = '0;
    prop_rank_i = '0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      draw_request();

      // reset with selections in flight, then a request in the first cycle after it
      if (cycle == CYCLES / 2) begin
        rst_ni = 1'b0;
        @(negedge clk_i);
        rst_ni = 1'b1;
        draw_request();
        in_valid_i = 1'b1;
      end
    end
    in_valid_i = 1'b0;
    repeat (20) @(negedge clk_i);
    $display("umt_pm_sort_fv: %0d cycles of random selections done", CYCLES);
    $finish;
  end

endmodule
