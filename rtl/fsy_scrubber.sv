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

    // Results
    output logic       sec_o,
    output logic       ded_o,
    output logic       log_valid_o,
    output log_entry_t log_o
);

  localparam int unsigned STORES = 2;
  localparam int unsigned TIMER_W = 12;
  localparam int unsigned ROAD_RAMS = ROAD_ENTRIES;
  localparam int unsigned ROAD_ROWS = 2 * ROAD_ROWS_PER_BANK;
  localparam int unsigned COEF_RAMS = COEF_WORDS;
  localparam int unsigned COEF_ROWS = 2 * CLASSES;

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

  assign ready = {coef_ready_i, road_ready_i};
  assign rsp   = {coef_rsp_i, road_rsp_i};

  // Walk every (RAM, row) of each store
  for (genvar store = 0; store < STORES; store++) begin : g_store
    localparam int unsigned RAMS = store == 0 ? ROAD_RAMS : COEF_RAMS;
    localparam int unsigned ROWS = store == 0 ? ROAD_ROWS : COEF_ROWS;

    logic                   due_q;
    logic                   valid_q;
    logic [STORE_RAM_W-1:0] ram_q;
    logic [STORE_ROW_W-1:0] row_q;
    logic                   issue;

    assign issue = enable_i && !valid_q && (tick || due_q);

    // Keep one missed tick while a request waits
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        due_q   <= 1'b0;
        valid_q <= 1'b0;
        ram_q   <= '0;
        row_q   <= '0;
      end else begin
        due_q <= enable_i && !issue && (due_q || tick);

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
  end

  assign road_req_o = req[0];
  assign coef_req_o = req[1];

  // Serialize the results, roads first
  assign take[0] = result_valid_q[0];
  assign take[1] = result_valid_q[1] && !result_valid_q[0];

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
          log_q.kind <= store == 0 ? LOG_SCRUB_ROAD : LOG_SCRUB_COEF;
          log_q.summary <= {
            14'd0,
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

  `FSY_ASSERT(ResultNotLost, rsp[0].valid |-> !result_valid_q[0] || take[0], clk_i, rst_ni)
  `FSY_ASSERT(CoefResultNotLost, rsp[1].valid |-> !result_valid_q[1] || take[1], clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(OutputsKnown, {road_req_o.valid, coef_req_o.valid, log_valid_o}, clk_i, rst_ni)

endmodule
