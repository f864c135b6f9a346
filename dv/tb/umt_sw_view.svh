`ifndef UMT_SW_VIEW_SVH
`define UMT_SW_VIEW_SVH

// decoders built on the register header
import "DPI-C" function int umt_sw_record_field(input bit [umt_pkg::REC_W-1:0] record,
                                                 input string name, output int unsigned value);
import "DPI-C" function int umt_sw_dci_payload_bit(input bit [umt_pkg::REC_W-1:0] record,
                                                    input int index);
import "DPI-C" function int unsigned umt_sw_pbch_payload(input bit [umt_pkg::REC_W-1:0] record);
import "DPI-C" function int umt_sw_register_field(input int unsigned register_value,
                                                   input string name, output int unsigned value);
import "DPI-C" function int umt_sw_error_bit(input int unsigned register_value, input string name,
                                              output int unsigned value);
import "DPI-C" function int umt_sw_constant(input string name, output int unsigned value);

// records and registers read through the register header, as firmware reads them, against
// the model's value of each field taken by member name. Every check returns "" or the list
// of fields that differ.
class umt_sw_view;
  int unsigned fields_checked;
  int unsigned records_checked;
  int unsigned registers_checked;

  local bit [umt_pkg::REC_W-1:0] seen;
  local string problems;

  local function void note(string text);
    problems = (problems == "") ? text : {problems, ", ", text};
  endfunction

  local function void field(string name, string member, longint unsigned expected);
    int unsigned value;
    fields_checked++;
    if (umt_sw_record_field(seen, name, value) == 0) note({name, " is not in the header"});
    else if (longint'(value) != expected)
      note($sformatf("%s reads %0d, model %s is %0d", name, value, member, expected));
  endfunction

  // a code of the header against the package's enum or flag
  local function void constant(string name, longint unsigned expected);
    int unsigned value;
    if (umt_sw_constant(name, value) == 0) note({name, " is not in the header"});
    else if (longint'(value) != expected)
      note($sformatf("%s is %0d in the header, %0d in the package", name, value, expected));
  endfunction

  local function void candidate(umt_pkg::rec_cand_t cand);
    field("UMT_REC_DESC", "cand.desc", cand.desc);
    field("UMT_REC_A", "cand.dci_size", cand.dci_size);
    field("UMT_REC_FIRST_CCE", "cand.first_cce", cand.first_cce);
    field("UMT_REC_AL", "cand.al", cand.al);
    field("UMT_REC_CELL", "cand.cell_id", cand.cell_id);
    if (cand.al.name() != "") constant({"UMT_", cand.al.name()}, cand.al);
  endfunction

  local function void dci(umt_pkg::rec_dci_t model);
    candidate(model.cand);
    field("UMT_DCI_RNTI_IDX", "rnti_idx", model.rnti_idx);
    field("UMT_DCI_RNTI", "rnti", model.rnti);
    field("UMT_DCI_METRIC", "metric", model.metric);
    field("UMT_DCI_RELIABILITY", "reliability", model.reliability);
    field("UMT_DCI_SAT_FRAC", "sat_frac", model.sat_frac);
    field("UMT_DCI_CCE_ZERO", "cce_zero_any", model.cce_zero_any);
    field("UMT_DCI_CCE_SAT", "cce_sat_any", model.cce_sat_any);
    fields_checked++;
    for (int i = 0; i < umt_pkg::MAX_A; i++) begin
      int bit_value = umt_sw_dci_payload_bit(seen, i);
      if (bit_value != int'(model.payload[i])) begin
        note($sformatf("payload bit a_%0d reads %0d, model payload[%0d] is %0d", i, bit_value, i,
                       model.payload[i]));
        break;
      end
    end
  endfunction

  local function void dtx(umt_pkg::rec_dtx_t model);
    candidate(model.cand);
    field("UMT_DTX_METRIC", "metric", model.metric);
    field("UMT_DTX_ABS_SUM", "abs_sum", model.abs_sum);
    field("UMT_DTX_ZERO_COUNT", "zero_count", model.zero_count);
    field("UMT_DTX_NEG_COUNT", "neg_count", model.neg_count);
    field("UMT_DTX_CRC_MATCH", "crc_match", model.crc_match);
    field("UMT_DTX_FAIL", "fail", model.fail);
    field("UMT_DTX_DESC_MASK", "desc_mask", model.desc_mask);
  endfunction

  local function void skip(umt_pkg::rec_skip_t model);
    candidate(model.cand);
    field("UMT_SKIP_SIZE_SEL", "size_sel", model.size_sel);
    field("UMT_SKIP_CAND_IDX", "cand_idx", model.cand_idx);
    field("UMT_SKIP_REASON", "reason", model.reason);
    field("UMT_SKIP_PBCH", "pbch", model.pbch);
    field("UMT_SKIP_V", "v", model.v);
    if (model.reason != umt_pkg::SKIP_NONE) constant({"UMT_", model.reason.name()}, model.reason);
  endfunction

  local function void abort_record(umt_pkg::rec_abort_t model);
    candidate(model.cand);
    field("UMT_ABORT_STAGE", "stage", model.stage);
    field("UMT_ABORT_RNTI_MASK", "rnti_mask", model.rnti_mask);
    field("UMT_ABORT_DESC_MASK", "desc_mask", model.desc_mask);
    field("UMT_ABORT_PBCH", "pbch", model.pbch);
    field("UMT_ABORT_V", "v", model.v);
    if (model.stage.name() != "") constant({"UMT_", model.stage.name()}, model.stage);
  endfunction

  local function void pbch(umt_pkg::rec_pbch_t model);
    int unsigned payload;
    candidate(model.cand);
    field("UMT_PBCH_METRIC", "metric", model.metric);
    field("UMT_PBCH_ABS_SUM", "abs_sum", model.abs_sum);
    field("UMT_PBCH_ZERO_COUNT", "zero_count", model.zero_count);
    field("UMT_PBCH_NEG_COUNT", "neg_count", model.neg_count);
    field("UMT_PBCH_FAIL", "fail", model.fail);
    field("UMT_PBCH_DESC_MASK", "desc_mask", model.desc_mask);
    field("UMT_PBCH_RESULT", "result", model.result);
    field("UMT_PBCH_V", "v", model.v);
    field("UMT_PBCH_SAT_FRAC", "sat_frac", model.sat_frac);
    field("UMT_PBCH_CCE_ZERO", "cce_zero_any", model.cce_zero_any);
    field("UMT_PBCH_CCE_SAT", "cce_sat_any", model.cce_sat_any);
    field("UMT_PBCH_RELIABILITY", "reliability", model.reliability);
    field("UMT_PBCH_N_ID", "n_id", model.n_id);
    fields_checked++;
    payload = umt_sw_pbch_payload(seen);
    if (payload != model.payload)
      note($sformatf("umt_pbch_payload reads %08h, model payload is %08h", payload, model.payload));
    if (model.result.name() != "") constant({"UMT_", model.result.name()}, model.result);
  endfunction

  local function void slot_end(umt_pkg::rec_slot_end_t model);
    field("UMT_SLOT_END_DECODES", "decodes", model.decodes);
    field("UMT_SLOT_END_DCIS", "dcis", model.dcis);
    field("UMT_SLOT_END_DTXS", "dtxs", model.dtxs);
    field("UMT_SLOT_END_SKIPS", "skips", model.skips);
    field("UMT_SLOT_END_ABORTS", "aborts", model.aborts);
    field("UMT_SLOT_END_PAIRS", "pairs", model.pairs);
    field("UMT_SLOT_END_OVERRUN", "overrun", model.overrun);
    field("UMT_SLOT_END_FLAGS", "flags", model.flags);
    field("UMT_SLOT_END_MERGED", "merged", model.merged);
    field("UMT_SLOT_END_PBCHS", "pbchs", model.pbchs);
    constant("UMT_SLOT_END_NO_TABLES", 1 << umt_pkg::SE_NO_TABLES);
    constant("UMT_SLOT_END_LATE_COMMIT", 1 << umt_pkg::SE_LATE_COMMIT);
    constant("UMT_SLOT_END_ENUM_DEADLINE", 1 << umt_pkg::SE_ENUM_DEADLINE);
    constant("UMT_SLOT_END_ENUM_BUDGET", 1 << umt_pkg::SE_ENUM_BUDGET);
    constant("UMT_SLOT_END_DEADLINE", 1 << umt_pkg::SE_DEADLINE);
  endfunction

  // a record from the ring against the model record that the scoreboard paired it with;
  // the sequence number is checked on its own
  function string check_record(umt_pkg::rec_t seen_record, umt_pkg::rec_t model);
    umt_pkg::rec_hdr_t hdr = model[$bits(umt_pkg::rec_hdr_t)-1:0];
    seen = seen_record;
    problems = "";
    records_checked++;
    field("UMT_REC_TYPE", "hdr.rec_type", hdr.rec_type);
    field("UMT_REC_FLAG", "hdr.flag", hdr.flag);
    field("UMT_REC_SLOT", "hdr.slot", hdr.slot);
    if (hdr.rec_type.name() != "") constant({"UMT_", hdr.rec_type.name()}, hdr.rec_type);
    case (hdr.rec_type)
      umt_pkg::REC_DCI: dci(umt_pkg::rec_dci_t'(model));
      umt_pkg::REC_DTX: dtx(umt_pkg::rec_dtx_t'(model));
      umt_pkg::REC_SKIP: skip(umt_pkg::rec_skip_t'(model));
      umt_pkg::REC_ABORT: abort_record(umt_pkg::rec_abort_t'(model));
      umt_pkg::REC_PBCH: pbch(umt_pkg::rec_pbch_t'(model));
      umt_pkg::REC_SLOT_END: slot_end(umt_pkg::rec_slot_end_t'(model));
      default: note($sformatf("model record of type %0d", hdr.rec_type));
    endcase
    return problems;
  endfunction

  function string check_seq(umt_pkg::rec_t seen_record, int unsigned expected);
    seen = seen_record;
    problems = "";
    field("UMT_REC_SEQ", "expected sequence number", expected);
    return problems;
  endfunction

  // named fields of a register read
  function string check_register(logic [31:0] value, string names[$], longint unsigned expected[$]);
    problems = "";
    registers_checked++;
    foreach (names[i]) begin
      int unsigned field_value;
      fields_checked++;
      if (umt_sw_register_field(value, names[i], field_value) == 0)
        note({names[i], " is not in the header"});
      else if (longint'(field_value) != expected[i])
        note($sformatf("%s of %08h reads %0d, expected %0d", names[i], value, field_value,
                       expected[i]));
    end
    return problems;
  endfunction

  // ERR_STATUS bit by bit through UMT_ERR_BIT, for the codes set in care
  function string check_error_bits(logic [31:0] value, logic [umt_pkg::NUM_ERR-1:0] expected,
                                   logic [umt_pkg::NUM_ERR-1:0] care);
    problems = "";
    registers_checked++;
    for (int code = 0; code < umt_pkg::NUM_ERR; code++) begin
      umt_pkg::err_e error_code = umt_pkg::err_e'(code);
      string name = {"UMT_", error_code.name()};
      int unsigned set;
      constant(name, code);
      if (!care[code]) continue;
      fields_checked++;
      if (umt_sw_error_bit(value, name, set) == 0) note({name, " is not in the header"});
      else if (set != int'(expected[code]))
        note($sformatf("ERR_STATUS %08h & UMT_ERR_BIT(%s) reads %0d, expected %0d", value, name,
                       set, expected[code]));
    end
    return problems;
  endfunction

  // an expected value written from the interface specification, split into its fields,
  // against the read value through the header; only fields wholly under the mask count
  function string check_expected(logic [15:0] address, logic [31:0] value, logic [31:0] expected,
                                 logic [31:0] mask);
    string names[$];
    int unsigned lsbs[$];
    int unsigned widths[$];
    string kept_names[$];
    longint unsigned kept_values[$];
    if (address == umt_pkg::REG_ERR_STATUS)
      return check_error_bits(value, expected[umt_pkg::NUM_ERR-1:0], mask[umt_pkg::NUM_ERR-1:0]);
    case (address)
      umt_pkg::REG_BUILD: begin
        names = '{"UMT_BUILD_ENGINES", "UMT_BUILD_CELLS_HALF", "UMT_BUILD_PES", "UMT_BUILD_DESCS",
                  "UMT_BUILD_CANDS_QUARTER"};
        lsbs = '{0, 4, 8, 16, 24};
        widths = '{3, 4, 8, 8, 8};
      end
      umt_pkg::REG_TABLE_STATUS: begin
        names = '{"UMT_TABLE_STATUS_ARMED", "UMT_TABLE_STATUS_PENDING",
                  "UMT_TABLE_STATUS_CORESET_ARMED", "UMT_TABLE_STATUS_ACTIVE",
                  "UMT_TABLE_STATUS_BUSY", "UMT_TABLE_STATUS_PENDING_SLOT"};
        lsbs = '{0, 1, 2, 3, 4, 16};
        widths = '{1, 1, 1, 1, 1, 16};
      end
      umt_pkg::REG_ERR_FIRST: begin
        names = '{"UMT_ERR_FIRST_CODE", "UMT_ERR_FIRST_VALID", "UMT_ERR_FIRST_SLOT"};
        lsbs = '{0, 8, 16};
        widths = '{4, 1, 16};
      end
      umt_pkg::REG_RING_WR_IDX, umt_pkg::REG_RING_RD_IDX, umt_pkg::REG_RING_ISSUE_IDX: begin
        names = '{"UMT_RING_IDX"};
        lsbs = '{0};
        widths = '{17};
      end
      umt_pkg::REG_RING_ERR_IDX: begin
        names = '{"UMT_RING_IDX", "UMT_RING_ERR_VALID"};
        lsbs = '{0, 31};
        widths = '{17, 1};
      end
      default: return "";
    endcase
    foreach (names[i]) begin
      logic [31:0] field_mask = ((32'd1 << widths[i]) - 1) << lsbs[i];
      if ((mask & field_mask) != field_mask) continue;
      kept_names.push_back(names[i]);
      kept_values.push_back(longint'((expected & field_mask) >> lsbs[i]));
    end
    if (kept_names.size() == 0) return "";
    return check_register(value, kept_names, kept_values);
  endfunction

  function string summary();
    return $sformatf("software view: %0d records and %0d register reads, %0d fields", records_checked,
                     registers_checked, fields_checked);
  endfunction
endclass

`endif
