`ifndef UMT_ASSERT_SVH
`define UMT_ASSERT_SVH

`ifdef SYNTHESIS
`define UMT_ASSERT_OFF
`endif
`ifdef UMT_NO_ASSERT
`define UMT_ASSERT_OFF
`endif

`ifdef UMT_ASSERT_OFF

`define UMT_ASSERT(name, prop)
`define UMT_ASSERT_KNOWN(name, sig)
`define UMT_ASSERT_NORESET(name, prop)
`define UMT_ASSERT_INIT(name, expr)
`define UMT_COVER(name, expr)

`else

// clocked on clk_i, disabled during reset
`define UMT_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
  else $error("assertion %m failed");

`define UMT_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
  else $error("assertion %m failed: %s is unknown", `"sig`");

// for modules without rst_ni, such as the ram wrappers
`define UMT_ASSERT_NORESET(name, prop) \
  name : assert property (@(posedge clk_i) (prop)) \
  else $error("assertion %m failed");

// elaboration-time parameter check
`define UMT_ASSERT_INIT(name, expr) \
  initial begin : name \
    if (!(expr)) $fatal(1, "parameter check %m failed: %s", `"expr`"); \
  end

`define UMT_COVER(name, expr) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (expr));

`endif

`endif
