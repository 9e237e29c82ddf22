// Segment path harness

`include "fsy_assert.svh"

module fsy_seg_harness
  import fsy_pkg::*;
#(
    localparam int unsigned PLANE_W = LAYERS * WIRES,
    localparam int unsigned PATTERN_W = WIRES * $bits(pattern_cell_t),
    localparam int unsigned SEG_W = WIRES * $bits(seg_cell_t),
    localparam int unsigned RSEG_W = WIRES * $bits(rseg_cell_t),
    localparam int unsigned LIST_W = $bits(rseg_list_t),
    localparam int unsigned COUNT_OUT_W = 7
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              start_i,
    input  logic [               SLOT_W-1:0]                  slot_i,
    input  logic                                              mask_bank_i,
    input  logic [          SUPERLAYERS-1:0][    COUNT_W-1:0] sl_min_i,
    input  logic [              REGIONS-1:0][      SUM_W-1:0] region_min_i,
    input  logic [              COUNT_W-1:0]                  dead_credit_i,
    input  logic [              SLOPE_W-1:0]                  slope_tol_i,
    input  logic [          SUPERLAYERS-1:0][    PLANE_W-1:0] hits_i,
    input  logic [          SUPERLAYERS-1:0][    PLANE_W-1:0] dead_i,
    input  logic                                              cfg_valid_i,
    input  logic                                              cfg_write_i,
    input  logic [          AXIL_ADDR_W-1:0]                  cfg_addr_i,
    input  logic [          AXIL_DATA_W-1:0]                  cfg_wdata_i,
    output logic                                              cfg_ready_o,
    output logic                                              cfg_error_o,
    output logic [          AXIL_DATA_W-1:0]                  cfg_rdata_o,
    output logic [          SUPERLAYERS-1:0]                  pattern_valid_o,
    output logic [          SUPERLAYERS-1:0][    SLOPE_W-1:0] pattern_index_o,
    output logic [          SUPERLAYERS-1:0]                  pattern_last_o,
    output logic [          SUPERLAYERS-1:0][  PATTERN_W-1:0] pattern_o,
    output logic [          SUPERLAYERS-1:0]                  seg_done_o,
    output logic [          SUPERLAYERS-1:0][     SLOT_W-1:0] seg_slot_o,
    output logic [          SUPERLAYERS-1:0][      SEG_W-1:0] seg_o,
    output logic [          SUPERLAYERS-1:0][COUNT_OUT_W-1:0] count_o,
    output logic [              REGIONS-1:0]                  pair_done_o,
    output logic [              REGIONS-1:0][     RSEG_W-1:0] rseg_o,
    output logic                                              done_o,
    output logic [               SLOT_W-1:0]                  slot_o,
    output logic [              REGIONS-1:0][     LIST_W-1:0] list_o,
    output logic [$bits(region_flags_t)-1:0]                  flags_o
);

  logic                                       rst_n;
  logic                                       armed;
  frame_ctl_t                                 ctl;
  cfg_req_t                                   cfg_req;
  cfg_rsp_t                                   cfg_rsp;
  shift_table_t  [            1:0]            shift_table;
  frame_ctl_t    [SUPERLAYERS-1:0]            finder_ctl;
  frame_ctl_t    [SUPERLAYERS-1:0]            seg_ctl;
  seg_cell_t     [SUPERLAYERS-1:0][WIRES-1:0] seg;
  frame_ctl_t    [    REGIONS-1:0]            pair_ctl;
  rseg_cell_t    [    REGIONS-1:0][WIRES-1:0] rseg;
  frame_ctl_t                                 compact_ctl;
  rseg_list_t    [    REGIONS-1:0]            list;
  region_flags_t                              flags;

  // Hold the units in reset until the testbench first asserts it. Verilator starts from a random
  // clock and reset and can see a clock edge before the testbench drives either.
  initial armed = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      armed <= 1'b1;
    end
  end

  assign rst_n = rst_ni && armed;

  // Assemble the frame control
  always_comb begin
    ctl                 = '0;
    ctl.slot            = slot_i;
    ctl.mask_bank       = mask_bank_i;
    ctl.cfg             = default_cfg();
    ctl.cfg.sl_min      = sl_min_i;
    ctl.cfg.region_min  = region_min_i;
    ctl.cfg.dead_credit = dead_credit_i;
    ctl.cfg.slope_tol   = slope_tol_i;
  end

  // Drive the table window
  always_comb begin
    cfg_req        = '0;
    cfg_req.valid  = cfg_valid_i;
    cfg_req.write  = cfg_write_i;
    cfg_req.target = CFG_SHIFT;
    cfg_req.addr   = cfg_addr_i;
    cfg_req.wdata  = cfg_wdata_i;
  end

  assign cfg_ready_o = cfg_rsp.ready;
  assign cfg_error_o = cfg_rsp.error;
  assign cfg_rdata_o = cfg_rsp.rdata;

  fsy_shift_table u_shift_table (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .cfg_req_i(cfg_req),
      .cfg_rsp_o(cfg_rsp),
      .table_o  (shift_table)
  );

  // Find and suppress each superlayer
  for (genvar s = 0; s < SUPERLAYERS; s++) begin : g_superlayer
    pattern_cell_t [WIRES-1:0] pattern;

    fsy_seg_finder u_finder (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .start_i        (start_i),
        .ctl_i          (ctl),
        .hits_i         (hits_i[s]),
        .dead_i         (dead_i[s]),
        .table_i        (shift_table),
        .pattern_valid_o(pattern_valid_o[s]),
        .pattern_index_o(pattern_index_o[s]),
        .pattern_last_o (pattern_last_o[s]),
        .pattern_o      (pattern),
        .ctl_o          (finder_ctl[s])
    );

    fsy_suppressor #(
        .SUPERLAYER(s)
    ) u_suppressor (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .pattern_valid_i(pattern_valid_o[s]),
        .pattern_index_i(pattern_index_o[s]),
        .pattern_last_i (pattern_last_o[s]),
        .pattern_i      (pattern),
        .ctl_i          (finder_ctl[s]),
        .done_o         (seg_done_o[s]),
        .ctl_o          (seg_ctl[s]),
        .seg_o          (seg[s]),
        .count_o        (count_o[s])
    );

    assign pattern_o[s]  = pattern;
    assign seg_o[s]      = seg[s];
    assign seg_slot_o[s] = seg_ctl[s].slot;
  end

  // Pair each region
  for (genvar r = 0; r < REGIONS; r++) begin : g_region
    fsy_region_pairer #(
        .REGION(r)
    ) u_pairer (
        .clk_i   (clk_i),
        .rst_ni  (rst_n),
        .start_i (seg_done_o[2*r]),
        .ctl_i   (seg_ctl[2*r]),
        .axial_i (seg[2*r]),
        .stereo_i(seg[2*r+1]),
        .done_o  (pair_done_o[r]),
        .ctl_o   (pair_ctl[r]),
        .rseg_o  (rseg[r])
    );

    assign rseg_o[r] = rseg[r];
    assign list_o[r] = list[r];
  end

  fsy_compactor u_compactor (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .start_i(pair_done_o[0]),
      .ctl_i  (pair_ctl[0]),
      .rseg_i (rseg),
      .done_o (done_o),
      .ctl_o  (compact_ctl),
      .list_o (list),
      .flags_o(flags)
  );

  assign slot_o  = compact_ctl.slot;
  assign flags_o = flags;

  `FSY_ASSERT(SuperlayersInStep, seg_done_o[0] |-> &seg_done_o, clk_i, rst_n)
  `FSY_ASSERT(RegionsInStep, pair_done_o[0] |-> &pair_done_o, clk_i, rst_n)

endmodule
