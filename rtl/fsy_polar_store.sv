// Refinement table store

`include "fsy_assert.svh"

module fsy_polar_store
  import fsy_pkg::*;
#(
    localparam int unsigned BANKS   = 2,
    localparam int unsigned ROWS    = BANKS * POLAR_WORDS,
    localparam int unsigned ROW_W   = $clog2(ROWS),
    localparam int unsigned DATA_W  = AXIL_DATA_W,
    localparam int unsigned CHECK_W = fsy_secded_pkg::check_width(DATA_W),
    localparam int unsigned WORD_W  = DATA_W + CHECK_W
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     read_i,
    input  logic        [ ROW_W-1:0] read_row_i,
    output logic                     read_valid_o,
    output logic        [DATA_W-1:0] read_data_o,
    output logic                     read_single_o,
    output logic                     read_double_o,
    output polar_bins_t [ BANKS-1:0] bins_o,
    input  logic        [ BANKS-1:0] bank_busy_i,
    input  cfg_req_t                 cfg_req_i,
    output cfg_rsp_t                 cfg_rsp_o,
    input  scrub_req_t               scrub_req_i,
    output logic                     scrub_ready_o,
    output scrub_rsp_t               scrub_rsp_o,
    output logic                     init_done_o
);

  // Window address: table words at 0x1000 bank + 4 word, bin words at 0x2000 + 0x10 bank + 4 j
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned WORD_BITS = $clog2(POLAR_WORDS);
  localparam int unsigned TABLE_BANK_BIT = WORD_LSB + WORD_BITS;
  localparam int unsigned BINS_BIT = TABLE_BANK_BIT + 1;
  localparam int unsigned BIN_WORD_BIT = WORD_LSB;
  localparam int unsigned BIN_BANK_BIT = 4;
  localparam int unsigned SHIFTS_W = 2 * POLAR_SHIFT_W;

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

  // Decode the window
  logic             bus_bins;
  logic             bus_in_range;
  logic [ROW_W-1:0] bus_row;
  logic             bus_bin_bank;
  logic             bus_bin_word;

  assign bus_bins = cfg_req_i.addr[BINS_BIT];
  assign bus_row = {cfg_req_i.addr[TABLE_BANK_BIT], cfg_req_i.addr[WORD_LSB+:WORD_BITS]};
  assign bus_bin_bank = cfg_req_i.addr[BIN_BANK_BIT];
  assign bus_bin_word = cfg_req_i.addr[BIN_WORD_BIT];
  assign bus_in_range = !bus_bins ||
      (cfg_req_i.addr[TABLE_BANK_BIT:BIN_BANK_BIT+1] == '0 && !cfg_req_i.addr[BIN_WORD_BIT+1]);

  // Bus request register
  logic                  bus_active_q;
  logic                  bus_pending_q;
  logic                  bus_write_q;
  logic     [ ROW_W-1:0] bus_row_q;
  logic     [WORD_W-1:0] bus_word_q;
  logic                  bus_accept;
  logic                  bus_table;
  logic                  bins_access;
  logic                  bins_write;
  logic                  bus_done;
  cfg_rsp_t              bus_rsp_d;
  cfg_rsp_t              bus_rsp_q;

  // Take a request once initialized, and not in the cycle its predecessor's response shows
  assign bus_accept  = cfg_req_i.valid && !bus_active_q && !bus_rsp_q.ready && init_done_o;
  assign bus_table   = bus_accept && bus_in_range && !bus_bins;
  assign bins_access = bus_accept && bus_in_range && bus_bins;
  assign bins_write  = bins_access && cfg_req_i.write;

  // Bin words, written directly by the bus
  polar_bins_t [BANKS-1:0] bins_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bins_q <= '0;
    end else if (bins_write) begin
      if (bus_bin_word) begin
        {bins_q[bus_bin_bank].azimuth_shift, bins_q[bus_bin_bank].polar_shift} <=
            cfg_req_i.wdata[SHIFTS_W-1:0];
      end else begin
        {bins_q[bus_bin_bank].azimuth_base, bins_q[bus_bin_bank].polar_base} <= cfg_req_i.wdata;
      end
    end
  end

  assign bins_o = bins_q;

  // Read a bin word
  logic [DATA_W-1:0] bins_rdata;

  always_comb begin
    if (bus_bin_word) begin
      bins_rdata = DATA_W'({bins_q[bus_bin_bank].azimuth_shift, bins_q[bus_bin_bank].polar_shift});
    end else begin
      bins_rdata = {bins_q[bus_bin_bank].azimuth_base, bins_q[bus_bin_bank].polar_base};
    end
  end

  // Scrub request register
  logic                    scrub_active_q;
  logic                    scrub_read_pending_q;
  logic                    scrub_lock_q;
  logic       [ ROW_W-1:0] scrub_row_q;
  logic                    scrub_in_range;
  logic                    scrub_accept;
  logic                    writeback_pending_q;
  logic       [WORD_W-1:0] writeback_word_q;
  scrub_rsp_t              scrub_rsp_d;
  scrub_rsp_t              scrub_rsp_q;

  assign scrub_ready_o  = init_done_o && !scrub_active_q;
  assign scrub_accept   = scrub_req_i.valid && scrub_ready_o;
  assign scrub_in_range = scrub_req_i.ram == '0 && 32'(scrub_req_i.row) < ROWS;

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

  // Encode the bus word as it is registered, so the RAM's write port sees a finished codeword
  logic [CHECK_W-1:0] bus_check;

  fsy_secded_enc #(
      .DATA_W(DATA_W)
  ) u_bus_encoder (
      .data_i (cfg_req_i.wdata),
      .check_o(bus_check)
  );

  // RAM port
  logic              ram_req;
  logic              ram_we;
  logic [ ROW_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_rdata;

  assign ram_req = grant_init || grant_pipe || grant_writeback || grant_bus || grant_scrub;
  assign ram_we  = grant_init || grant_writeback || (grant_bus && bus_write_q);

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

  // The initializer writes zero data, whose check bits are zero too
  always_comb begin
    ram_wdata = '0;
    if (grant_writeback) begin
      ram_wdata = writeback_word_q;
    end else if (grant_bus) begin
      ram_wdata = bus_word_q;
    end
  end

  fsy_sp_ram #(
      .DEPTH(ROWS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Read pipeline tags
  read_tag_t ram_tag_q;
  read_tag_t decoded_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_tag_q <= '0;
      decoded_tag_q <= '0;
    end else begin
      ram_tag_q <= '{pipe: grant_pipe, bus: grant_bus && !bus_write_q, scrub: grant_scrub};
      decoded_tag_q <= ram_tag_q;
    end
  end

  // Decode the word as it leaves the RAM
  logic [DATA_W-1:0] decoded_data;
  logic              decoded_single;
  logic              decoded_double;
  logic [DATA_W-1:0] decoded_data_q;
  logic              decoded_single_q;
  logic              decoded_double_q;

  fsy_secded_dec #(
      .DATA_W(DATA_W)
  ) u_decoder (
      .data_i  (ram_rdata[DATA_W-1:0]),
      .check_i (ram_rdata[WORD_W-1:DATA_W]),
      .data_o  (decoded_data),
      .single_o(decoded_single),
      .double_o(decoded_double)
  );

  always_ff @(posedge clk_i) begin
    if (ram_tag_q != '0) begin
      decoded_data_q <= decoded_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded_single_q <= 1'b0;
      decoded_double_q <= 1'b0;
    end else if (ram_tag_q != '0) begin
      decoded_single_q <= decoded_single;
      decoded_double_q <= decoded_double;
    end
  end

  // Encode a corrected word for its write-back
  logic [CHECK_W-1:0] writeback_check;

  fsy_secded_enc #(
      .DATA_W(DATA_W)
  ) u_writeback_encoder (
      .data_i (decoded_data_q),
      .check_o(writeback_check)
  );

  assign read_valid_o  = decoded_tag_q.pipe;
  assign read_data_o   = decoded_data_q;
  assign read_single_o = decoded_single_q;
  assign read_double_o = decoded_double_q;

  // Bus state
  always_comb begin
    bus_rsp_d = '0;
    bus_done  = 1'b0;
    if (bus_accept && !bus_in_range) begin
      bus_rsp_d.ready = 1'b1;
      bus_rsp_d.error = 1'b1;
      bus_done = 1'b1;
    end else if (bins_access) begin
      bus_rsp_d.ready = 1'b1;
      bus_rsp_d.rdata = cfg_req_i.write ? '0 : bins_rdata;
      bus_done = 1'b1;
    end else if (grant_bus && bus_write_q) begin
      bus_rsp_d.ready = 1'b1;
      bus_done = 1'b1;
    end else if (decoded_tag_q.bus) begin
      bus_rsp_d.ready = 1'b1;
      bus_rsp_d.rdata = decoded_data_q;
      bus_done = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_active_q  <= 1'b0;
      bus_pending_q <= 1'b0;
      bus_write_q   <= 1'b0;
      bus_row_q     <= '0;
      bus_word_q    <= '0;
      bus_rsp_q     <= '0;
    end else begin
      bus_rsp_q <= bus_rsp_d;
      if (bus_table) begin
        bus_active_q  <= 1'b1;
        bus_pending_q <= 1'b1;
        bus_write_q   <= cfg_req_i.write;
        bus_row_q     <= bus_row;
        bus_word_q    <= {bus_check, cfg_req_i.wdata};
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

  assign cfg_rsp_o = bus_rsp_q;

  // Scrub state
  always_comb begin
    scrub_rsp_d = '0;
    scrub_rsp_d.row = STORE_ROW_W'(scrub_row_q);
    if (scrub_accept && !scrub_in_range) begin
      scrub_rsp_d.valid = 1'b1;
      scrub_rsp_d.ram   = scrub_req_i.ram;
      scrub_rsp_d.row   = scrub_req_i.row;
    end else if (grant_writeback) begin
      scrub_rsp_d.valid = 1'b1;
      scrub_rsp_d.corrected = 1'b1;
    end else if (decoded_tag_q.scrub && !decoded_single_q) begin
      scrub_rsp_d.valid = 1'b1;
      scrub_rsp_d.uncorrectable = decoded_double_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_active_q       <= 1'b0;
      scrub_read_pending_q <= 1'b0;
      scrub_lock_q         <= 1'b0;
      scrub_row_q          <= '0;
      writeback_pending_q  <= 1'b0;
      writeback_word_q     <= '0;
      scrub_rsp_q          <= '0;
    end else begin
      scrub_rsp_q <= scrub_rsp_d;
      if (scrub_accept) begin
        scrub_active_q       <= scrub_in_range;
        scrub_read_pending_q <= scrub_in_range;
        scrub_row_q          <= ROW_W'(scrub_req_i.row);
      end
      if (grant_scrub) begin
        scrub_read_pending_q <= 1'b0;
        scrub_lock_q         <= 1'b1;
      end

      // Write a corrected word back, or finish
      if (decoded_tag_q.scrub) begin
        if (decoded_single_q) begin
          writeback_pending_q <= 1'b1;
          writeback_word_q    <= {writeback_check, decoded_data_q};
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

  // Unused address bits
  logic unused_addr;
  assign unused_addr = ^{cfg_req_i.addr[AXIL_ADDR_W-1:BINS_BIT+1], cfg_req_i.addr[WORD_LSB-1:0],
                         cfg_req_i.target};

  // Arbiter and protocol checks
  `FSY_ASSERT(GrantOneHot, $onehot0(
                               {grant_init, grant_pipe, grant_writeback, grant_bus, grant_scrub}),
              clk_i, rst_ni)
  `FSY_ASSERT(ReadGranted, read_i |-> grant_pipe, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(BusInsideScrub, grant_bus && scrub_lock_q, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(ServedBeforeInit, init_busy_q && (bus_accept || bus_rsp_q.ready), clk_i, rst_ni)
  `FSY_ASSERT(WritebackOnlyLocked, writeback_pending_q |-> scrub_lock_q, clk_i, rst_ni)
  `FSY_ASSERT(LockOnlyActive, scrub_lock_q |-> scrub_active_q, clk_i, rst_ni)
  `FSY_ASSERT(PendingOnlyActive, bus_pending_q |-> bus_active_q, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(ResponseIdle, bus_rsp_d.ready && !bus_active_q && !bus_accept, clk_i, rst_ni)
  `FSY_ASSERT(PolarTarget, cfg_req_i.valid |-> cfg_req_i.target == CFG_POLAR, clk_i, rst_ni)

  // A bank that a frame in the refinement reads is never written, neither its words nor its bins
  `FSY_ASSERT_NEVER(WriteBusyTable, grant_bus && bus_write_q && bank_busy_i[bus_row_q[ROW_W-1]],
                    clk_i, rst_ni)
  `FSY_ASSERT_NEVER(WriteBusyBins, bins_write && bank_busy_i[bus_bin_bank], clk_i, rst_ni)

  `FSY_ASSERT_KNOWN(RequestKnown, cfg_req_i.valid, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(ReadKnown, read_i, clk_i, rst_ni)

endmodule
