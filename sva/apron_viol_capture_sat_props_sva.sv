// Bound checker of apron_viol_capture's per-class counters at saturation, proved from any state
// by formal/apron_viol_capture_sat_fv.sv: one count per cycle with an enabled violation of the
// class in an active cycle, all ones held and never wrapped, CTRL.CLEAR_COUNTERS clears (a
// violation in the cycle of the clear reads 1) (doc/spec.rst, "Violation capture").
`include "apron_defs.vh"

module apron_viol_capture_sat_props_sva (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             check_active,
    input logic                             raw_flag,
    input logic                             stale_reg_flag,
    input logic                             stale_mem_flag,
    input logic                             redirect_miss_flag,
    input logic                             pcseq_flag,
    input logic                             orphan_flag,
    input logic                             overrun_flag,
    input logic                             lost_wb_flag,
    input logic                             underrun_flag,
    input logic [   `APRON_NUM_CLASSES-1:0] mode_class_en,
    input logic                             ctrl_clear_counters,
    input logic [`APRON_NUM_CLASSES*32-1:0] class_counts
);

  localparam integer NumClasses = `APRON_NUM_CLASSES;
  localparam integer CountW = 32;
  localparam logic [CountW-1:0] CountMax = '1;
  localparam logic [CountW-1:0] CountOne = CountW'(1);

  // An underrun is counted in the overrun class, once with an overrun in the same cycle.
  wire [NumClasses-1:0] raised = {
    lost_wb_flag,
    overrun_flag || underrun_flag,
    orphan_flag,
    pcseq_flag,
    redirect_miss_flag,
    stale_mem_flag,
    stale_reg_flag,
    raw_flag
  };
  wire [NumClasses-1:0] counted = raised & mode_class_en & {NumClasses{check_active}};

  logic prev_run;
  logic prev_clear;
  logic [NumClasses-1:0] prev_counted;
  always_ff @(posedge clk) begin
    prev_run     <= rst_n;
    prev_clear   <= ctrl_clear_counters;
    prev_counted <= counted;
  end

  for (genvar class_index = 0; class_index < NumClasses; class_index++) begin : g_class
    wire [CountW-1:0] count = class_counts[class_index*CountW+:CountW];
    logic [CountW-1:0] prev_count;
    wire prev_event = prev_counted[class_index];
    wire [CountW-1:0] expect_count = !prev_run ? '0 :
        prev_clear ? (prev_event ? CountOne : '0) :
        !prev_event ? prev_count : (prev_count == CountMax) ? CountMax : prev_count + CountOne;

    always_ff @(posedge clk) prev_count <= count;

    a_sat_count_exact :
    assert property (@(posedge clk) disable iff (!rst_n) count == expect_count)
    else
      $error("viol_capture: class %0d count %0h, expected %0h", class_index, count, expect_count);

    a_sat_count_never_wraps :
    assert property (@(posedge clk) disable iff (!rst_n)
        prev_run && !prev_clear && prev_count == CountMax |-> count == CountMax)
    else $error("viol_capture: class %0d count left all ones without a clear", class_index);
  end

endmodule

bind apron_viol_capture apron_viol_capture_sat_props_sva u_viol_capture_sat_props_sva (.*);
