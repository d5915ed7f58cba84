// apron_watch capture stage: one register on every core tap pin the watch unit uses and on the
// shared time, so the comparators judge registered pins and stay off the core's timing paths.
`include "apron_watch_defs.vh"

module apron_watch_capture #(
    parameter integer XLEN         = 32,
    parameter integer EXT_TIMEBASE = 0
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            tap_fetch_valid,
    input  wire [XLEN-1:0] tap_fetch_pc,
    input  wire            tap_decode_fire,
    input  wire [XLEN-1:0] tap_decode_pc,
    input  wire            tap_exec_fire,
    input  wire            tap_exec_kill,
    input  wire            tap_exec_redirect,
    input  wire [XLEN-1:0] tap_exec_target,
    input  wire            tap_wb_en,
    input  wire [     4:0] tap_wb_rd,
    input  wire [XLEN-1:0] tap_wb_data,
    input  wire            tap_dmem_valid,
    input  wire            tap_dmem_write,
    input  wire            tap_pipe_empty,
    // The shared time is read only with EXT_TIMEBASE = 1; with 0 the unit counts its own
    // cycles and the port is left unused by design.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    63:0] ts_value,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire            cap_fetch_valid,
    output wire [XLEN-1:0] cap_fetch_pc,
    output wire            cap_decode_fire,
    output wire [XLEN-1:0] cap_decode_pc,
    output wire            cap_exec_fire,
    output wire            cap_exec_kill,
    output wire            cap_exec_redirect,
    output wire [XLEN-1:0] cap_exec_target,
    output wire            cap_wb_en,
    output wire [     4:0] cap_wb_rd,
    output wire [XLEN-1:0] cap_wb_data,
    output wire            cap_dmem_valid,
    output wire            cap_dmem_write,
    output wire            cap_pipe_empty,
    output wire [    63:0] cap_ts_value
);

  // Strobes and their qualifiers: reset, so no event is seen in the first cycle after reset.
  reg            fetch_valid_reg;
  reg            decode_fire_reg;
  reg            exec_fire_reg;
  reg            exec_kill_reg;
  reg            exec_redirect_reg;
  reg            wb_en_reg;
  reg            dmem_valid_reg;
  reg            dmem_write_reg;
  reg            pipe_empty_reg;

  // Payload fields: only read when their strobe is high, so they carry no reset.
  reg [XLEN-1:0] fetch_pc_reg;
  reg [XLEN-1:0] decode_pc_reg;
  reg [XLEN-1:0] exec_target_reg;
  reg [     4:0] wb_rd_reg;
  reg [XLEN-1:0] wb_data_reg;

  // The next value of every capture register is its tap pin.
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid_reg   <= 1'b0;
      decode_fire_reg   <= 1'b0;
      exec_fire_reg     <= 1'b0;
      exec_kill_reg     <= 1'b0;
      exec_redirect_reg <= 1'b0;
      wb_en_reg         <= 1'b0;
      dmem_valid_reg    <= 1'b0;
      dmem_write_reg    <= 1'b0;
      pipe_empty_reg    <= 1'b0;
    end else begin
      fetch_valid_reg   <= tap_fetch_valid;
      decode_fire_reg   <= tap_decode_fire;
      exec_fire_reg     <= tap_exec_fire;
      exec_kill_reg     <= tap_exec_kill;
      exec_redirect_reg <= tap_exec_redirect;
      wb_en_reg         <= tap_wb_en;
      dmem_valid_reg    <= tap_dmem_valid;
      dmem_write_reg    <= tap_dmem_write;
      pipe_empty_reg    <= tap_pipe_empty;
    end
  end

  always @(posedge clk) begin
    fetch_pc_reg    <= tap_fetch_pc;
    decode_pc_reg   <= tap_decode_pc;
    exec_target_reg <= tap_exec_target;
    wb_rd_reg       <= tap_wb_rd;
    wb_data_reg     <= tap_wb_data;
  end

  generate
    if (EXT_TIMEBASE != 0) begin : g_shared
      // Loaded in every cycle, reset cycles included, and not reset: in cycle 0 it holds the
      // last reset cycle's shared time, as the monitor's sample does.
      reg [63:0] ts_value_reg;

      always @(posedge clk) begin
        ts_value_reg <= ts_value;
      end

      assign cap_ts_value = ts_value_reg;
    end else begin : g_own
      assign cap_ts_value = 64'd0;
    end
  endgenerate

  assign cap_fetch_valid   = fetch_valid_reg;
  assign cap_fetch_pc      = fetch_pc_reg;
  assign cap_decode_fire   = decode_fire_reg;
  assign cap_decode_pc     = decode_pc_reg;
  assign cap_exec_fire     = exec_fire_reg;
  assign cap_exec_kill     = exec_kill_reg;
  assign cap_exec_redirect = exec_redirect_reg;
  assign cap_exec_target   = exec_target_reg;
  assign cap_wb_en         = wb_en_reg;
  assign cap_wb_rd         = wb_rd_reg;
  assign cap_wb_data       = wb_data_reg;
  assign cap_dmem_valid    = dmem_valid_reg;
  assign cap_dmem_write    = dmem_write_reg;
  assign cap_pipe_empty    = pipe_empty_reg;

endmodule
