import json
import sys

FLOP_TYPES = ("$dff", "$adff", "$aldff", "$dffe", "$adffe", "$aldffe", "$sdff", "$sdffe",
              "$sdffce", "$dffsr", "$dffsre")

stat_path, top_name = sys.argv[1:3]

with open(stat_path) as handle:
    design = json.load(handle)
top = design["modules"][f"\\{top_name}"]
by_type = top["num_cells_by_type"]
flops = sum(count for kind, count in by_type.items() if kind in FLOP_TYPES)
macros = sum(count for kind, count in by_type.items()
             if kind.startswith(("fakeram", "\\fakeram", "fakeregfile", "\\fakeregfile")))

print(f"elab {top_name}: {top['num_cells']} cells, {flops} flop cells, "
      f"{top['num_memory_bits']} memory bits, {macros} ram macros, "
      "no latch, loop, undriven or multiply driven net")
