// Tag cache test top

module qd_tagc_tb
  import qd_pkg::*;
  import qd_tag_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic       [   RANGE_W-1:0]       prot_base,
    input  logic       [   RANGE_W-1:0]       prot_limit,
    input  logic       [   RANGE_W-1:0]       carve_base,
    input  logic       [           1:0]       look_valid,
    output logic                              look_ready,
    input  logic       [           1:0]       look_store,
    input  logic       [           1:0][36:0] look_tline,
    input  logic       [           1:0][ 4:0] look_chunk,
    input  logic       [           1:0][ 3:0] look_gmask,
    input  logic       [           1:0][15:0] look_stag,
    input  logic       [           1:0][ 6:0] look_ticket,
    output logic       [           1:0]       acc_valid,
    output logic       [           1:0][ 6:0] acc_ticket,
    output logic       [           1:0]       done_valid,
    output logic       [           1:0][ 6:0] done_ticket,
    output logic       [           1:0][15:0] done_atag,
    output logic       [           1:0][ 3:0] done_uncorr,
    input  logic                              rop_valid,
    input  logic       [           1:0]       rop_op,
    input  logic       [   RANGE_W-1:0]       rop_base,
    input  logic       [   RANGE_W-1:0]       rop_limit,
    output logic                              rop_busy,
    input  logic                              report_ready,
    output logic       [           6:0]       report_count,
    output logic       [           3:0]       evt_corrected,
    output logic                              evt_uncorrectable,
    output logic                              evt_table_full,
    output logic                              evt_fault_valid,
    output logic       [          36:0]       evt_fault_tline,
    output logic       [           7:0]       evt_fault_words,
    output logic                              evt_fault_set_only,
    output logic                              evt_fault_not_held,
    output logic       [           4:0]       evt_damaged_words,
    output logic                              evt_tl_read,
    output logic                              evt_tl_write,
    output logic                              evt_range_done,
    output logic                              tl_req_valid,
    input  logic                              tl_req_ready,
    output logic                              tl_req_write,
    output logic       [    ADDR_W-1:0]       tl_req_addr,
    output logic       [    LINE_W-1:0]       tl_req_data,
    input  logic                              tl_rdata_valid,
    output logic                              tl_rdata_ready,
    input  logic       [    LINE_W-1:0]       tl_rdata,
    input  logic                              tl_wrsp_valid,
    output logic                              tl_wrsp_ready
);

  qd_tag_cfg_t            tag_cfg;
  qd_tlook_t   [1:0]      looks;
  qd_tdone_t   [1:0]      dones;
  qd_tag_rop_t            rop;
  qd_tc_evt_t             evt;

  // Pack the configuration and range operation
  always_comb begin
    tag_cfg            = '0;
    tag_cfg.enable     = 1'b1;
    tag_cfg.prot_base  = prot_base;
    tag_cfg.prot_limit = prot_limit;
    tag_cfg.carve_base = carve_base;
    rop.op             = qd_rop_e'(rop_op);
    rop.base           = rop_base;
    rop.limit          = rop_limit;
  end

  // Pack the lookups and unpack the results
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assign looks[lane].store      = look_store[lane];
    assign looks[lane].tline      = look_tline[lane];
    assign looks[lane].chunk      = look_chunk[lane];
    assign looks[lane].gmask      = look_gmask[lane];
    assign looks[lane].stag       = look_stag[lane];
    assign looks[lane].ticket     = look_ticket[lane];
    assign done_ticket[lane]      = dones[lane].ticket;
    assign done_atag[lane]        = dones[lane].atag;
    assign done_uncorr[lane]      = dones[lane].uncorr;
  end

  assign evt_corrected     = evt.corrected;
  assign evt_uncorrectable = evt.uncorrectable;
  assign evt_table_full     = evt.table_full;
  assign evt_fault_valid    = evt.fault_valid;
  assign evt_fault_tline    = evt.fault.tline;
  assign evt_fault_words    = evt.fault.words;
  assign evt_fault_set_only = evt.fault.set_only;
  assign evt_fault_not_held = evt.fault.not_held;
  assign evt_damaged_words  = evt.damaged_words;
  assign evt_tl_read       = evt.tl_read;
  assign evt_tl_write      = evt.tl_write;
  assign evt_range_done    = evt.range_done;

  // Reports waiting in the queue, which the test watches fill
  assign report_count      = u_tagc.u_rpt.count_q;

  qd_tagc u_tagc (
      .clk              (clk),
      .rst_n            (rst_n),
      .role             (ROLE_HOME),
      .flt_tag_cfg      (tag_cfg),
      .tx_tc_look_valid (look_valid),
      .tc_tx_look_ready (look_ready),
      .tx_tc_look       (looks),
      .tc_tx_acc_valid  (acc_valid),
      .tc_tx_acc        (acc_ticket),
      .tc_tx_done_valid (done_valid),
      .tc_tx_done       (dones),
      .flt_tc_rop_valid (rop_valid),
      .flt_tc_rop       (rop),
      .tc_flt_rop_busy  (rop_busy),
      .tc_flt_evt       (evt),
      .flt_tc_report_ready(report_ready),
      .tl_req_valid     (tl_req_valid),
      .tl_req_ready     (tl_req_ready),
      .tl_req_write     (tl_req_write),
      .tl_req_addr      (tl_req_addr),
      .tl_req_data      (tl_req_data),
      .tl_rdata_valid   (tl_rdata_valid),
      .tl_rdata_ready   (tl_rdata_ready),
      .tl_rdata         (tl_rdata),
      .tl_wrsp_valid    (tl_wrsp_valid),
      .tl_wrsp_ready    (tl_wrsp_ready)
  );

  // Reach the data array words through the macro models. Data row r of a bank sits in macro row r / 64 at
  // address r mod 64. Columns 0 to 7 hold data words 0 to 7, and column 8 holds their check bits. Column c
  // is column c mod 4 of data part c / 4.
  `define QD_TC_DATA(bank, row, col) \
  u_tagc.g_bank[bank].u_bank.u_rows.g_data[(col) / 4].u_ram.g_macro.g_row[row].g_col[(col) % 4].u_macro.mem_q

  `define QD_TC_CASE(bank, row, col) \
  (bank) * 36 + (row) * 9 + (col): begin \
    word = `QD_TC_DATA(bank, row, col)[address]; \
    `QD_TC_DATA(bank, row, col)[address] = word ^ flip; \
  end

  `define QD_TC_ROW(bank, row) \
  `QD_TC_CASE(bank, row, 0) \
  `QD_TC_CASE(bank, row, 1) \
  `QD_TC_CASE(bank, row, 2) \
  `QD_TC_CASE(bank, row, 3) \
  `QD_TC_CASE(bank, row, 4) \
  `QD_TC_CASE(bank, row, 5) \
  `QD_TC_CASE(bank, row, 6) \
  `QD_TC_CASE(bank, row, 7) \
  `QD_TC_CASE(bank, row, 8)

  // Read one macro word of a data row and flip the bits set in flip
  function automatic longint data_access(input int bank, input int row, input int column, input longint flip);
    logic [63:0] word;
    int address;
    address = row % 64;
    word = '0;
    case (bank * 36 + (row / 64) * 9 + column)
      `QD_TC_ROW(0, 0)
      `QD_TC_ROW(0, 1)
      `QD_TC_ROW(0, 2)
      `QD_TC_ROW(0, 3)
      `QD_TC_ROW(1, 0)
      `QD_TC_ROW(1, 1)
      `QD_TC_ROW(1, 2)
      `QD_TC_ROW(1, 3)
      `QD_TC_ROW(2, 0)
      `QD_TC_ROW(2, 1)
      `QD_TC_ROW(2, 2)
      `QD_TC_ROW(2, 3)
      `QD_TC_ROW(3, 0)
      `QD_TC_ROW(3, 1)
      `QD_TC_ROW(3, 2)
      `QD_TC_ROW(3, 3)
      default: $error("data_access: no bank %0d row %0d column %0d", bank, row, column);
    endcase
    return longint'(word);
  endfunction

  export "DPI-C" function data_access;

  `undef QD_TC_ROW
  `undef QD_TC_CASE
  `undef QD_TC_DATA

  // Reach the directory macros: one row of five columns, address s / 4 in bank s mod 4
  `define QD_TC_DIR(bank, col) u_tagc.g_bank[bank].u_bank.u_dir.u_ram.g_macro.g_row[0].g_col[col].u_macro.mem_q

  `define QD_TC_DIR_CASE(bank, col) \
  (bank) * 5 + (col): begin \
    word = `QD_TC_DIR(bank, col)[address]; \
    `QD_TC_DIR(bank, col)[address] = word ^ flip; \
  end

  `define QD_TC_DIR_BANK(bank) \
  `QD_TC_DIR_CASE(bank, 0) \
  `QD_TC_DIR_CASE(bank, 1) \
  `QD_TC_DIR_CASE(bank, 2) \
  `QD_TC_DIR_CASE(bank, 3) \
  `QD_TC_DIR_CASE(bank, 4)

  // Read one macro word of a directory row and flip the bits set in flip
  function automatic longint dir_access(input int bank, input int address, input int column, input longint flip);
    logic [63:0] word;
    word = '0;
    case (bank * 5 + column)
      `QD_TC_DIR_BANK(0)
      `QD_TC_DIR_BANK(1)
      `QD_TC_DIR_BANK(2)
      `QD_TC_DIR_BANK(3)
      default: $error("dir_access: no bank %0d column %0d", bank, column);
    endcase
    return longint'(word);
  endfunction

  export "DPI-C" function dir_access;

  `undef QD_TC_DIR_BANK
  `undef QD_TC_DIR_CASE
  `undef QD_TC_DIR

  // Reach the mask macros: row r of a bank in macro row r / 64 at address r mod 64, three columns
  `define QD_TC_MASK(bank, row, col) \
  u_tagc.g_bank[bank].u_bank.u_rows.u_mask.g_macro.g_row[row].g_col[col].u_macro.mem_q

  `define QD_TC_MASK_CASE(bank, row, col) \
  (bank) * 12 + (row) * 3 + (col): begin \
    word = `QD_TC_MASK(bank, row, col)[address]; \
    `QD_TC_MASK(bank, row, col)[address] = word ^ flip; \
  end

  `define QD_TC_MASK_ROW(bank, row) \
  `QD_TC_MASK_CASE(bank, row, 0) \
  `QD_TC_MASK_CASE(bank, row, 1) \
  `QD_TC_MASK_CASE(bank, row, 2)

  // Read one macro word of a mask row and flip the bits set in flip
  function automatic longint mask_access(input int bank, input int row, input int column, input longint flip);
    logic [63:0] word;
    int address;
    address = row % 64;
    word = '0;
    case (bank * 12 + (row / 64) * 3 + column)
      `QD_TC_MASK_ROW(0, 0)
      `QD_TC_MASK_ROW(0, 1)
      `QD_TC_MASK_ROW(0, 2)
      `QD_TC_MASK_ROW(0, 3)
      `QD_TC_MASK_ROW(1, 0)
      `QD_TC_MASK_ROW(1, 1)
      `QD_TC_MASK_ROW(1, 2)
      `QD_TC_MASK_ROW(1, 3)
      `QD_TC_MASK_ROW(2, 0)
      `QD_TC_MASK_ROW(2, 1)
      `QD_TC_MASK_ROW(2, 2)
      `QD_TC_MASK_ROW(2, 3)
      `QD_TC_MASK_ROW(3, 0)
      `QD_TC_MASK_ROW(3, 1)
      `QD_TC_MASK_ROW(3, 2)
      `QD_TC_MASK_ROW(3, 3)
      default: $error("mask_access: no bank %0d row %0d column %0d", bank, row, column);
    endcase
    return longint'(word);
  endfunction

  export "DPI-C" function mask_access;

  `undef QD_TC_MASK_ROW
  `undef QD_TC_MASK_CASE
  `undef QD_TC_MASK

endmodule
