// Store scrubber

`include "fsy_assert.svh"

module fsy_scrubber
  import fsy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control
    input logic       enable_i,
    input logic [7:0] interval_i,

    // Road store
    output scrub_req_t road_req_o,
    input  logic       road_ready_i,
    input  scrub_rsp_t road_rsp_i,

    // Coefficient store
    output scrub_req_t coef_req_o,
    input  logic       coef_ready_i,
    input  scrub_rsp_t coef_rsp_i,

    // Refinement table
    output scrub_req_t polar_req_o,
    input  logic       polar_ready_i,
    input  scrub_rsp_t polar_rsp_i,

    // Results
    output logic       sec_o,
    output logic       ded_o,
    output logic       log_valid_o,
    output log_entry_t log_o
);

  localparam int unsigned STORES = 3;
  localparam int unsigned STORE_ROAD = 0;
  localparam int unsigned STORE_COEF = 1;
  localparam int unsigned STORE_POLAR = 2;
  localparam int unsigned TIMER_W = 12;
  localparam int unsigned ROAD_RAMS = ROAD_ENTRIES;
  localparam int unsigned ROAD_ROWS = 2 * ROAD_ROWS_PER_BANK;
  localparam int unsigned COEF_RAMS = COEF_WORDS;
  localparam int unsigned COEF_ROWS = 2 * CLASSES;
  localparam int unsigned POLAR_RAMS = 1;
  localparam int unsigned POLAR_ROWS = 2 * POLAR_WORDS;
  localparam log_kind_e [STORES-1:0] STORE_KIND = {LOG_SCRUB_POLAR, LOG_SCRUB_COEF, LOG_SCRUB_ROAD};

  logic       [TIMER_W-1:0] timer_q;
  logic       [TIMER_W-1:0] limit;
  logic                     tick;

  scrub_req_t [ STORES-1:0] req;
  logic       [ STORES-1:0] ready;
  scrub_rsp_t [ STORES-1:0] rsp;
  scrub_rsp_t [ STORES-1:0] result_q;
  logic       [ STORES-1:0] result_valid_q;
  logic       [ STORES-1:0] take;

  logic                     sec_q;
  logic                     ded_q;
  logic                     log_valid_q;
  log_entry_t               log_q;

  // Tick once per interval x 16 cycles, also after the interval was shortened
  assign limit = {interval_i, 4'h0} - 1'b1;
  assign tick  = enable_i && timer_q >= limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else if (!enable_i || tick) begin
      timer_q <= '0;
    end else begin
      timer_q <= timer_q + 1'b1;
    end
  end

  assign ready = {polar_ready_i, coef_ready_i, road_ready_i};
  assign rsp   = {polar_rsp_i, coef_rsp_i, road_rsp_i};

  // Walk every (RAM, row) of each store
  for (genvar store = 0; store < STORES; store++) begin : g_store
    localparam int unsigned RAMS = store == STORE_ROAD ? ROAD_RAMS :
        store == STORE_COEF ? COEF_RAMS : POLAR_RAMS;
    localparam int unsigned ROWS = store == STORE_ROAD ? ROAD_ROWS :
        store == STORE_COEF ? COEF_ROWS : POLAR_ROWS;

    logic                   due_q;
    logic                   valid_q;
    logic                   waiting_q;
    logic [STORE_RAM_W-1:0] ram_q;
    logic [STORE_ROW_W-1:0] row_q;
    logic                   issue;

    // Issue only when the last result is logged, so a result never waits behind its successor
    assign issue = enable_i && !valid_q && !waiting_q && !result_valid_q[store] && (tick || due_q);

    // Keep one missed tick while a request waits
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        due_q     <= 1'b0;
        valid_q   <= 1'b0;
        waiting_q <= 1'b0;
        ram_q     <= '0;
        row_q     <= '0;
      end else begin
        due_q <= enable_i && !issue && (due_q || tick);

        // Track the response of the taken request
        if (valid_q && ready[store]) begin
          waiting_q <= 1'b1;
        end else if (rsp[store].valid) begin
          waiting_q <= 1'b0;
        end

        if (valid_q && ready[store]) begin
          valid_q <= 1'b0;
          if (32'(ram_q) == RAMS - 1) begin
            ram_q <= '0;
            row_q <= 32'(row_q) == ROWS - 1 ? '0 : row_q + 1'b1;
          end else begin
            ram_q <= ram_q + 1'b1;
          end
        end else if (issue) begin
          valid_q <= 1'b1;
        end
      end
    end

    always_comb begin
      req[store] = '0;
      req[store].valid = valid_q;
      req[store].ram = ram_q;
      req[store].row = row_q;
    end

    `FSY_ASSERT(RequestHeld, valid_q && !ready[store] |=> valid_q && $stable(req[store]), clk_i,
                rst_ni)
    `FSY_ASSERT(WalkInRange, 32'(ram_q) < RAMS && 32'(row_q) < ROWS, clk_i, rst_ni)
    `FSY_ASSERT(ResponseOfRequest, rsp[store].valid |-> waiting_q && !valid_q, clk_i, rst_ni)
    `FSY_ASSERT(ResultNotLost, rsp[store].valid |-> !result_valid_q[store], clk_i, rst_ni)
  end

  assign road_req_o  = req[STORE_ROAD];
  assign coef_req_o  = req[STORE_COEF];
  assign polar_req_o = req[STORE_POLAR];

  // Serialize the results, roads first, then coefficients, then the refinement table
  always_comb begin
    for (int store = 0; store < STORES; store++) begin
      take[store] = result_valid_q[store];
      for (int earlier = 0; earlier < store; earlier++) begin
        if (result_valid_q[earlier]) begin
          take[store] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
      result_valid_q <= '0;
    end else begin
      for (int store = 0; store < STORES; store++) begin
        if (rsp[store].valid) begin
          result_valid_q[store] <= 1'b1;
          result_q[store] <= rsp[store];
        end else if (take[store]) begin
          result_valid_q[store] <= 1'b0;
        end
      end
    end
  end

  // Count and log every error found
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_q <= 1'b0;
      ded_q <= 1'b0;
      log_valid_q <= 1'b0;
      log_q <= '0;
    end else begin
      sec_q <= 1'b0;
      ded_q <= 1'b0;
      log_valid_q <= 1'b0;
      for (int store = 0; store < STORES; store++) begin
        if (take[store]) begin
          sec_q <= result_q[store].corrected && !result_q[store].uncorrectable;
          ded_q <= result_q[store].uncorrectable;
          log_valid_q <= result_q[store].corrected || result_q[store].uncorrectable;
          log_q.kind <= STORE_KIND[store];
          log_q.summary <= {
            (SUMMARY_W - 2)'(0),
            result_q[store].uncorrectable,
            result_q[store].corrected && !result_q[store].uncorrectable
          };
          log_q.word <= {12'd0, result_q[store].ram, 4'd0, result_q[store].row};
        end
      end
    end
  end

  assign sec_o = sec_q;
  assign ded_o = ded_q;
  assign log_valid_o = log_valid_q;
  assign log_o = log_q;

  `FSY_ASSERT(OneResultTaken, $onehot0(take), clk_i, rst_ni)
  `FSY_ASSERT(PolarRowInBank,
              polar_req_o.valid |-> polar_req_o.ram == '0 && 32'(polar_req_o.row) < POLAR_ROWS,
              clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(OutputsKnown, {road_req_o.valid, coef_req_o.valid, polar_req_o.valid,
                                   log_valid_o}, clk_i, rst_ni)

endmodule
