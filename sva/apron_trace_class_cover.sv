// Violation-class cover points of the monitor, one per class and core pipeline. apron_trace_cover
// holds one instance in the generate block of the build's BYPASS mode: Verilator sums a cover
// property over every instance of its module in a build, so the block's name is what tells the
// modes apart in the coverage data.
`include "apron_defs.vh"

module apron_trace_class_cover (
    input wire                          clk,
    input wire                          on_s2,
    input wire                          on_s3,
    input wire [`APRON_NUM_CLASSES-1:0] cycle_class
);

  c_raw_s2 :
  cover property (@(posedge clk) on_s2 && cycle_class[`APRON_CLASS_RAW]);
  c_raw_s3 :
  cover property (@(posedge clk) on_s3 && cycle_class[`APRON_CLASS_RAW]);
  c_stale_reg_s2 :
  cover property (@(posedge clk) on_s2 && cycle_class[`APRON_CLASS_STALE_REG]);
  c_stale_reg_s3 :
  cover property (@(posedge clk) on_s3 && cycle_class[`APRON_CLASS_STALE_REG]);
  c_stale_mem_s2 :
  cover property (@(posedge clk) on_s2 && cycle_class[`APRON_CLASS_STALE_MEM]);
  c_stale_mem_s3 :
  cover property (@(posedge clk) on_s3 && cycle_class[`APRON_CLASS_STALE_MEM]);
  c_redirect_s2 :
  cover property (@(posedge clk) on_s2 && cycle_class[`APRON_CLASS_REDIRECT]);
  c_redirect_s3 :
  cover property (@(posedge clk) on_s3 && cycle_class[`APRON_CLASS_REDIRECT]);
  c_pcseq_s2 :
  cover property (@(posedge clk) on_s2 && cycle_class[`APRON_CLASS_PCSEQ]);
  c_pcseq_s3 :
  cover property (@(posedge clk) on_s3 && cycle_class[`APRON_CLASS_PCSEQ]);
  c_orphan_s2 :
  cover property (@(posedge clk) on_s2 && cycle_class[`APRON_CLASS_ORPHAN]);
  c_orphan_s3 :
  cover property (@(posedge clk) on_s3 && cycle_class[`APRON_CLASS_ORPHAN]);
  c_overrun_s2 :
  cover property (@(posedge clk) on_s2 && cycle_class[`APRON_CLASS_OVERRUN]);
  c_overrun_s3 :
  cover property (@(posedge clk) on_s3 && cycle_class[`APRON_CLASS_OVERRUN]);
  c_lost_wb_s2 :
  cover property (@(posedge clk) on_s2 && cycle_class[`APRON_CLASS_LOST_WB]);
  c_lost_wb_s3 :
  cover property (@(posedge clk) on_s3 && cycle_class[`APRON_CLASS_LOST_WB]);

endmodule
