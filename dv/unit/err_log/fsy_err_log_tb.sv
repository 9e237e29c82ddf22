// Error log unit bench

module fsy_err_log_tb
  import fsy_pkg::*;
#(
    parameter int unsigned SOURCES = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       [SOURCES-1:0] entry_valid_i,
    input log_entry_t [SOURCES-1:0] entry_i,

    input  logic              pop_i,
    output logic              head_valid_o,
    output log_entry_t        head_o,
    output logic       [ 5:0] count_o,
    output logic       [15:0] lost_o,
    output logic              lost_event_o
);

  logic armed;
  logic rst_n;

  // Hold the log in reset until the testbench first asserts it. Verilator starts from a random
  // clock and reset and can see a clock edge before the testbench drives either.
  initial armed = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      armed <= 1'b1;
    end
  end

  assign rst_n = rst_ni && armed;

  fsy_err_log #(
      .SOURCES(SOURCES)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .entry_valid_i(entry_valid_i),
      .entry_i      (entry_i),
      .pop_i        (pop_i),
      .head_valid_o (head_valid_o),
      .head_o       (head_o),
      .count_o      (count_o),
      .lost_o       (lost_o),
      .lost_event_o (lost_event_o)
  );

endmodule
