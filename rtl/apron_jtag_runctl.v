// apron_jtag run control on clk: halt, resume and step the core through the halt_req /
// resume_req / halted handshake, halt on any unmasked trigger in the next cycle, keep the
// halt's cause and cycle, and send a status snapshot whenever the status handshake is free.
`include "apron_jtag_defs.vh"

module apron_jtag_runctl #(
    parameter integer NUM_TRIG = 4
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // Command handshake destination
    input  wire                         cmd_valid,
    // Mask bits at and above NUM_TRIG are ignored by the specification.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`APRON_JTAG_CMD_W-1:0] cmd_word,
    /* verilator lint_on UNUSEDSIGNAL */
    // Status handshake source
    output wire                         sts_send,
    output wire [`APRON_JTAG_STS_W-1:0] sts_word,
    input  wire                         sts_busy,
    // Core
    output wire                         halt_req,
    output wire                         resume_req,
    input  wire                         halted,
    input  wire                         tap_exec_fire,
    input  wire                         tap_exec_kill,
    input  wire [         NUM_TRIG-1:0] trig_in
);

  localparam integer STEP_W = `APRON_JTAG_STEP_W;
  localparam integer CYCLE_W = `APRON_JTAG_CYCLE_W;
  localparam integer INDEX_W = `APRON_JTAG_INDEX_W;

  reg [`APRON_JTAG_RC_STATE_W-1:0] state_reg;
  reg [`APRON_JTAG_RC_STATE_W-1:0] state_next;
  reg stepping_reg;
  reg stepping_next;
  reg [STEP_W-1:0] steps_reg;
  reg [STEP_W-1:0] steps_next;
  reg [NUM_TRIG-1:0] mask_reg;
  reg [NUM_TRIG-1:0] mask_next;
  reg [`APRON_JTAG_CAUSE_W-1:0] cause_reg;
  reg [`APRON_JTAG_CAUSE_W-1:0] cause_next;
  reg [INDEX_W-1:0] index_reg;
  reg [INDEX_W-1:0] index_next;
  reg [CYCLE_W-1:0] halt_cycle_reg;
  reg [CYCLE_W-1:0] halt_cycle_next;
  reg [CYCLE_W-1:0] cycle_reg;
  // The requests are flops of their own, so the core sees no decoding glitch.
  reg halt_req_reg;
  reg resume_req_reg;

  // ---------------------------------------------------------------- command fields
  wire cmd_halt = cmd_valid && cmd_word[`APRON_JTAG_CMD_HALT];
  wire cmd_resume = cmd_valid && cmd_word[`APRON_JTAG_CMD_RESUME];
  wire cmd_step = cmd_valid && cmd_word[`APRON_JTAG_CMD_STEP];
  wire cmd_set_mask = cmd_valid && cmd_word[`APRON_JTAG_CMD_SET_MASK];
  wire cmd_clear = cmd_valid && cmd_word[`APRON_JTAG_CMD_CLEAR];
  wire [NUM_TRIG-1:0] cmd_mask = cmd_word[`APRON_JTAG_CMD_MASK_LSB+:NUM_TRIG];
  wire [STEP_W-1:0] cmd_count = cmd_word[`APRON_JTAG_CMD_COUNT_LSB+:STEP_W];

  // ---------------------------------------------------------------- halt reasons
  wire                running = (state_reg == `APRON_JTAG_RUN)
                             || ((state_reg == `APRON_JTAG_RESUME_WAIT) && !halted);
  wire retire = tap_exec_fire && !tap_exec_kill;
  wire [NUM_TRIG-1:0] trig_hits = trig_in & ~mask_reg;
  wire trig_hit = |trig_hits;
  wire step_done = stepping_reg && retire && (steps_reg == {{(STEP_W - 1) {1'b0}}, 1'b1});
  wire halt_now = running && (trig_hit || step_done || cmd_halt);
  reg [INDEX_W-1:0] trig_index;

  // The lowest-numbered unmasked trigger names the halt.
  integer trig;
  always @* begin
    trig_index = {INDEX_W{1'b0}};
    for (trig = NUM_TRIG - 1; trig >= 0; trig = trig - 1) begin
      if (trig_hits[trig]) begin
        trig_index = trig[INDEX_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------- state
  always @* begin
    state_next      = state_reg;
    stepping_next   = stepping_reg;
    steps_next      = steps_reg;
    mask_next       = mask_reg;
    cause_next      = cause_reg;
    index_next      = index_reg;
    halt_cycle_next = halt_cycle_reg;
    if (cmd_set_mask) begin
      mask_next = cmd_mask;
    end
    if (cmd_clear) begin
      cause_next      = `APRON_JTAG_CAUSE_NONE;
      index_next      = {INDEX_W{1'b0}};
      halt_cycle_next = {CYCLE_W{1'b0}};
    end
    if (running && stepping_reg && retire) begin
      steps_next = steps_reg - {{(STEP_W - 1) {1'b0}}, 1'b1};
    end
    if (halt_now) begin
      state_next      = `APRON_JTAG_HALT_WAIT;
      stepping_next   = 1'b0;
      steps_next      = {STEP_W{1'b0}};
      halt_cycle_next = cycle_reg;
      index_next      = trig_hit ? trig_index : {INDEX_W{1'b0}};
      if (trig_hit) begin
        cause_next = `APRON_JTAG_CAUSE_TRIGGER;
      end else if (step_done) begin
        cause_next = `APRON_JTAG_CAUSE_STEP;
      end else begin
        cause_next = `APRON_JTAG_CAUSE_DEBUGGER;
      end
    end else if ((state_reg == `APRON_JTAG_RUN) && halted) begin
      // The core halted by itself.
      state_next      = `APRON_JTAG_HALTED;
      stepping_next   = 1'b0;
      steps_next      = {STEP_W{1'b0}};
      halt_cycle_next = cycle_reg;
      index_next      = {INDEX_W{1'b0}};
      cause_next      = `APRON_JTAG_CAUSE_CORE;
    end else if ((state_reg == `APRON_JTAG_RESUME_WAIT) && !halted) begin
      state_next = `APRON_JTAG_RUN;
    end else if ((state_reg == `APRON_JTAG_HALT_WAIT) && halted) begin
      state_next = `APRON_JTAG_HALTED;
    end else if (state_reg == `APRON_JTAG_HALTED) begin
      if (!halted) begin
        state_next = `APRON_JTAG_RUN;
      end else if (cmd_step && (cmd_count != {STEP_W{1'b0}})) begin
        state_next    = `APRON_JTAG_RESUME_WAIT;
        stepping_next = 1'b1;
        steps_next    = cmd_count;
      end else if (cmd_resume) begin
        state_next = `APRON_JTAG_RESUME_WAIT;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= `APRON_JTAG_RUN;
      stepping_reg   <= 1'b0;
      steps_reg      <= {STEP_W{1'b0}};
      mask_reg       <= {NUM_TRIG{1'b1}};
      cause_reg      <= `APRON_JTAG_CAUSE_NONE;
      index_reg      <= {INDEX_W{1'b0}};
      halt_cycle_reg <= {CYCLE_W{1'b0}};
      cycle_reg      <= {CYCLE_W{1'b0}};
      halt_req_reg   <= 1'b0;
      resume_req_reg <= 1'b0;
    end else begin
      state_reg      <= state_next;
      stepping_reg   <= stepping_next;
      steps_reg      <= steps_next;
      mask_reg       <= mask_next;
      cause_reg      <= cause_next;
      index_reg      <= index_next;
      halt_cycle_reg <= halt_cycle_next;
      cycle_reg      <= cycle_reg + {{(CYCLE_W - 1) {1'b0}}, 1'b1};
      halt_req_reg   <= state_next == `APRON_JTAG_HALT_WAIT;
      resume_req_reg <= state_next == `APRON_JTAG_RESUME_WAIT;
    end
  end

  assign halt_req   = halt_req_reg;
  assign resume_req = resume_req_reg;

  // ---------------------------------------------------------------- status snapshot
  reg [7:0] mask_field;

  always @* begin
    mask_field               = 8'd0;
    mask_field[NUM_TRIG-1:0] = mask_reg;
  end

  assign sts_send = !sts_busy;
  assign sts_word = {
    halt_cycle_reg, steps_reg, mask_field, index_reg, cause_reg, state_reg, stepping_reg, halted
  };

endmodule
