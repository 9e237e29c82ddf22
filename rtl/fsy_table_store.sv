// Table store

`include "fsy_assert.svh"

module fsy_table_store
  import fsy_pkg::*;
#(
    parameter  int unsigned RAMS    = 8,
    parameter  int unsigned ROWS    = 2048,
    localparam int unsigned ROW_W   = $clog2(ROWS),
    localparam int unsigned DATA_W  = AXIL_DATA_W,
    localparam int unsigned CHECK_W = fsy_secded_pkg::check_width(DATA_W),
    localparam int unsigned WORD_W  = DATA_W + CHECK_W,
    localparam int unsigned ERROR_COUNT_W = 4
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       read_i,
    input  logic       [        ROW_W-1:0]             read_row_i,
    output logic                                       read_valid_o,
    output logic       [         RAMS-1:0][DATA_W-1:0] read_data_o,
    output logic       [         RAMS-1:0]             read_single_o,
    output logic       [         RAMS-1:0]             read_double_o,
    output logic       [ERROR_COUNT_W-1:0]             sec_count_o,
    output logic       [ERROR_COUNT_W-1:0]             ded_count_o,
    input  logic                                       bus_valid_i,
    input  logic                                       bus_write_i,
    input  logic                                       bus_in_range_i,
    input  logic       [  STORE_RAM_W-1:0]             bus_ram_i,
    input  logic       [        ROW_W-1:0]             bus_row_i,
    input  logic       [       DATA_W-1:0]             bus_wdata_i,
    output cfg_rsp_t                                   bus_rsp_o,
    input  scrub_req_t                                 scrub_req_i,
    output logic                                       scrub_ready_o,
    output scrub_rsp_t                                 scrub_rsp_o,
    output logic                                       init_done_o
);

  // Scrub and bus words use the read pipeline of all RAMs and pick their own RAM at the end.

  typedef struct packed {
    logic pipe;
    logic bus;
    logic scrub;
  } read_tag_t;

  // Initializer
  logic             init_busy_q;
  logic [ROW_W-1:0] init_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_row_q  <= '0;
    end else if (init_busy_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == ROW_W'(ROWS - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_busy_q;

  // Bus request register
  logic                       bus_active_q;
  logic                       bus_pending_q;
  logic                       bus_write_q;
  logic     [STORE_RAM_W-1:0] bus_ram_q;
  logic     [      ROW_W-1:0] bus_row_q;
  logic     [     DATA_W-1:0] bus_wdata_q;
  logic                       bus_accept;
  logic                       bus_done;
  cfg_rsp_t                   bus_rsp_d;
  cfg_rsp_t                   bus_rsp_q;

  // Take a request once initialized, and not in the cycle its predecessor's response shows
  assign bus_accept = bus_valid_i && !bus_active_q && !bus_rsp_q.ready && init_done_o;

  // Scrub request register
  logic                         scrub_active_q;
  logic                         scrub_read_pending_q;
  logic                         scrub_lock_q;
  logic       [STORE_RAM_W-1:0] scrub_ram_q;
  logic       [      ROW_W-1:0] scrub_row_q;
  logic                         scrub_in_range;
  logic                         scrub_accept;
  logic                         writeback_pending_q;
  logic       [     DATA_W-1:0] writeback_data_q;
  scrub_rsp_t                   scrub_rsp_d;
  scrub_rsp_t                   scrub_rsp_q;

  assign scrub_ready_o  = init_done_o && !scrub_active_q;
  assign scrub_accept   = scrub_req_i.valid && scrub_ready_o;
  assign scrub_in_range = 32'(scrub_req_i.ram) < RAMS && 32'(scrub_req_i.row) < ROWS;

  // Arbiter: pipeline, scrub write-back, bus, scrub read
  logic grant_init;
  logic grant_pipe;
  logic grant_writeback;
  logic grant_bus;
  logic grant_scrub;

  assign grant_init = init_busy_q;
  assign grant_pipe = !init_busy_q && read_i;
  assign grant_writeback = !init_busy_q && !read_i && writeback_pending_q;
  assign grant_bus = !init_busy_q && !read_i && !writeback_pending_q && bus_pending_q &&
      !scrub_lock_q;
  assign grant_scrub = !init_busy_q && !read_i && !writeback_pending_q &&
      !(bus_pending_q && !scrub_lock_q) && scrub_read_pending_q;

  // RAM port
  logic [       RAMS-1:0]             ram_req;
  logic                               ram_we;
  logic [      ROW_W-1:0]             ram_addr;
  logic [     DATA_W-1:0]             ram_wdata;
  logic [    CHECK_W-1:0]             ram_wcheck;
  logic [       RAMS-1:0][WORD_W-1:0] ram_rdata;
  logic [STORE_RAM_W-1:0]             word_ram;

  assign word_ram = grant_bus ? bus_ram_q : scrub_ram_q;

  always_comb begin
    for (int unsigned r = 0; r < RAMS; r++) begin
      ram_req[r] = grant_init || grant_pipe ||
          ((grant_writeback || grant_bus || grant_scrub) && word_ram == STORE_RAM_W'(r));
    end
  end

  assign ram_we = grant_init || grant_writeback || (grant_bus && bus_write_q);

  always_comb begin
    ram_addr = scrub_row_q;
    if (grant_init) begin
      ram_addr = init_row_q;
    end else if (grant_pipe) begin
      ram_addr = read_row_i;
    end else if (grant_bus) begin
      ram_addr = bus_row_q;
    end
  end

  // Encode the write word; the initializer writes zero data
  always_comb begin
    ram_wdata = '0;
    if (grant_writeback) begin
      ram_wdata = writeback_data_q;
    end else if (grant_bus) begin
      ram_wdata = bus_wdata_q;
    end
  end

  fsy_secded_enc #(
      .DATA_W(DATA_W)
  ) u_encoder (
      .data_i (ram_wdata),
      .check_o(ram_wcheck)
  );

  for (genvar r = 0; r < RAMS; r++) begin : g_ram
    fsy_sp_ram #(
        .DEPTH(ROWS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req[r]),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i({ram_wcheck, ram_wdata}),
        .rdata_o(ram_rdata[r])
    );
  end

  // Read pipeline tags
  read_tag_t ram_tag_q;
  read_tag_t raw_tag_q;
  read_tag_t decoded_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_tag_q <= '0;
      raw_tag_q <= '0;
      decoded_tag_q <= '0;
    end else begin
      ram_tag_q <= '{pipe: grant_pipe, bus: grant_bus && !bus_write_q, scrub: grant_scrub};
      raw_tag_q <= ram_tag_q;
      decoded_tag_q <= raw_tag_q;
    end
  end

  // Register the RAM words
  logic [RAMS-1:0][WORD_W-1:0] raw_q;

  always_ff @(posedge clk_i) begin
    if (ram_tag_q != '0) begin
      raw_q <= ram_rdata;
    end
  end

  // Decode every word
  logic [RAMS-1:0][DATA_W-1:0] decoded_data;
  logic [RAMS-1:0]             decoded_single;
  logic [RAMS-1:0]             decoded_double;
  logic [RAMS-1:0][DATA_W-1:0] decoded_data_q;
  logic [RAMS-1:0]             decoded_single_q;
  logic [RAMS-1:0]             decoded_double_q;

  for (genvar r = 0; r < RAMS; r++) begin : g_decoder
    fsy_secded_dec #(
        .DATA_W(DATA_W)
    ) u_decoder (
        .data_i  (raw_q[r][DATA_W-1:0]),
        .check_i (raw_q[r][WORD_W-1:DATA_W]),
        .data_o  (decoded_data[r]),
        .single_o(decoded_single[r]),
        .double_o(decoded_double[r])
    );
  end

  always_ff @(posedge clk_i) begin
    if (raw_tag_q != '0) begin
      decoded_data_q <= decoded_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded_single_q <= '0;
      decoded_double_q <= '0;
    end else if (raw_tag_q != '0) begin
      decoded_single_q <= decoded_single;
      decoded_double_q <= decoded_double;
    end
  end

  assign read_valid_o  = decoded_tag_q.pipe;
  assign read_data_o   = decoded_data_q;
  assign read_single_o = decoded_single_q;
  assign read_double_o = decoded_double_q;

  // Count pipeline read errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_count_o <= '0;
      ded_count_o <= '0;
    end else if (decoded_tag_q.pipe) begin
      sec_count_o <= ERROR_COUNT_W'($countones(decoded_single_q));
      ded_count_o <= ERROR_COUNT_W'($countones(decoded_double_q));
    end else begin
      sec_count_o <= '0;
      ded_count_o <= '0;
    end
  end

  // Pick the word of a bus or scrub read
  logic [     DATA_W-1:0] word_data;
  logic                   word_single;
  logic                   word_double;
  logic [STORE_RAM_W-1:0] result_ram;

  assign result_ram = decoded_tag_q.bus ? bus_ram_q : scrub_ram_q;

  always_comb begin
    word_data   = '0;
    word_single = 1'b0;
    word_double = 1'b0;
    for (int unsigned r = 0; r < RAMS; r++) begin
      if (result_ram == STORE_RAM_W'(r)) begin
        word_data   = decoded_data_q[r];
        word_single = decoded_single_q[r];
        word_double = decoded_double_q[r];
      end
    end
  end

  // Bus state
  always_comb begin
    bus_rsp_d = '0;
    bus_done  = 1'b0;
    if (bus_accept && !bus_in_range_i) begin
      bus_rsp_d.ready = 1'b1;
      bus_rsp_d.error = 1'b1;
      bus_done = 1'b1;
    end else if (grant_bus && bus_write_q) begin
      bus_rsp_d.ready = 1'b1;
      bus_done = 1'b1;
    end else if (decoded_tag_q.bus) begin
      bus_rsp_d.ready = 1'b1;
      bus_rsp_d.rdata = word_data;
      bus_done = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_active_q  <= 1'b0;
      bus_pending_q <= 1'b0;
      bus_write_q   <= 1'b0;
      bus_ram_q     <= '0;
      bus_row_q     <= '0;
      bus_wdata_q   <= '0;
      bus_rsp_q     <= '0;
    end else begin
      bus_rsp_q <= bus_rsp_d;
      if (bus_accept) begin
        bus_active_q  <= bus_in_range_i;
        bus_pending_q <= bus_in_range_i;
        bus_write_q   <= bus_write_i;
        bus_ram_q     <= bus_ram_i;
        bus_row_q     <= bus_row_i;
        bus_wdata_q   <= bus_wdata_i;
      end else begin
        if (grant_bus) begin
          bus_pending_q <= 1'b0;
        end
        if (bus_done) begin
          bus_active_q <= 1'b0;
        end
      end
    end
  end

  assign bus_rsp_o = bus_rsp_q;

  // Scrub state
  always_comb begin
    scrub_rsp_d = '0;
    scrub_rsp_d.ram = scrub_ram_q;
    scrub_rsp_d.row = STORE_ROW_W'(scrub_row_q);
    if (scrub_accept && !scrub_in_range) begin
      scrub_rsp_d.valid = 1'b1;
      scrub_rsp_d.ram   = scrub_req_i.ram;
      scrub_rsp_d.row   = scrub_req_i.row;
    end else if (grant_writeback) begin
      scrub_rsp_d.valid = 1'b1;
      scrub_rsp_d.corrected = 1'b1;
    end else if (decoded_tag_q.scrub && !word_single) begin
      scrub_rsp_d.valid = 1'b1;
      scrub_rsp_d.uncorrectable = word_double;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_active_q       <= 1'b0;
      scrub_read_pending_q <= 1'b0;
      scrub_lock_q         <= 1'b0;
      scrub_ram_q          <= '0;
      scrub_row_q          <= '0;
      writeback_pending_q  <= 1'b0;
      writeback_data_q     <= '0;
      scrub_rsp_q          <= '0;
    end else begin
      scrub_rsp_q <= scrub_rsp_d;
      if (scrub_accept) begin
        scrub_active_q       <= scrub_in_range;
        scrub_read_pending_q <= scrub_in_range;
        scrub_ram_q          <= scrub_req_i.ram;
        scrub_row_q          <= ROW_W'(scrub_req_i.row);
      end
      if (grant_scrub) begin
        scrub_read_pending_q <= 1'b0;
        scrub_lock_q         <= 1'b1;
      end

      // Write a corrected word back, or finish
      if (decoded_tag_q.scrub) begin
        if (word_single) begin
          writeback_pending_q <= 1'b1;
          writeback_data_q    <= word_data;
        end else begin
          scrub_active_q <= 1'b0;
          scrub_lock_q   <= 1'b0;
        end
      end
      if (grant_writeback) begin
        writeback_pending_q <= 1'b0;
        scrub_active_q      <= 1'b0;
        scrub_lock_q        <= 1'b0;
      end
    end
  end

  assign scrub_rsp_o = scrub_rsp_q;

  // Arbiter and protocol checks
  `FSY_ASSERT(GrantOneHot, $onehot0(
                               {grant_init, grant_pipe, grant_writeback, grant_bus, grant_scrub}),
              clk_i, rst_ni)
  `FSY_ASSERT_NEVER(BusInsideScrub, grant_bus && scrub_lock_q, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(ReadDuringInit, read_i && init_busy_q, clk_i, rst_ni)
  `FSY_ASSERT(WritebackOnlyLocked, writeback_pending_q |-> scrub_lock_q, clk_i, rst_ni)
  `FSY_ASSERT(LockOnlyActive, scrub_lock_q |-> scrub_active_q, clk_i, rst_ni)
  `FSY_ASSERT(PendingOnlyActive, bus_pending_q |-> bus_active_q, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(ResponseIdle, bus_rsp_d.ready && !bus_active_q && !bus_accept, clk_i, rst_ni)
  `FSY_ASSERT(BusInRange, bus_pending_q |-> 32'(bus_ram_q) < RAMS, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(ReadKnown, read_i, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(GrantsKnown, ram_req, clk_i, rst_ni)

endmodule
