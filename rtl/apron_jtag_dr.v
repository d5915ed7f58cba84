// apron_jtag data registers on tck: the shared DR shift register, the IDCODE, BYPASS, CONTROL,
// BUS and RUNCTL captures and updates, the BUS access status, the sticky bits and the latest
// run-control status snapshot. Sends requests and commands, takes responses and snapshots.
`include "apron_jtag_defs.vh"

module apron_jtag_dr #(
    parameter integer        ADDR_W   = 32,
    parameter integer        NUM_TRIG = 4,
    parameter         [31:0] IDCODE   = 32'h10A70001
) (
    input  wire                         tck,
    input  wire                         tck_rst,
    input  wire                         lr_tck,
    input  wire [ `APRON_JTAG_IR_W-1:0] ir,
    input  wire                         capture_dr,
    input  wire                         shift_dr,
    input  wire                         update_dr,
    input  wire                         tdi,
    output wire                         dr_tdo,
    // Request handshake source: {address, write data, write}
    output wire                         req_send,
    output wire [          ADDR_W+32:0] req_word,
    input  wire                         req_busy,
    // Response handshake destination: {data, resp}
    input  wire                         rsp_valid,
    input  wire [`APRON_JTAG_RSP_W-1:0] rsp_word,
    // Command handshake source
    output wire                         cmd_send,
    output wire [`APRON_JTAG_CMD_W-1:0] cmd_word,
    input  wire                         cmd_busy,
    // Status handshake destination
    input  wire                         sts_valid,
    input  wire [`APRON_JTAG_STS_W-1:0] sts_word
);

  localparam integer BUS_W = `APRON_JTAG_BUS_HDR_W + ADDR_W;
  localparam integer RUNCTL_W = `APRON_JTAG_RUNCTL_W;
  localparam integer SHIFT_W = (BUS_W > RUNCTL_W) ? BUS_W : RUNCTL_W;
  localparam [SHIFT_W-1:0] ONE = {{(SHIFT_W - 1) {1'b0}}, 1'b1};
  // Bits kept below the top bit of each register length when shifting
  localparam [SHIFT_W-1:0] KEEP_32 = (ONE << (`APRON_JTAG_CONTROL_W - 1)) - ONE;
  localparam [SHIFT_W-1:0] KEEP_BUS = (ONE << (BUS_W - 1)) - ONE;
  localparam [SHIFT_W-1:0] KEEP_RUNCTL = (ONE << (RUNCTL_W - 1)) - ONE;
  localparam [7:0] ADDR_W_FIELD = ADDR_W[7:0];
  localparam [3:0] NUM_TRIG_FIELD = NUM_TRIG[3:0];

  // ---------------------------------------------------------------- selection
  wire                         sel_idcode = ir == `APRON_JTAG_IR_IDCODE;
  wire                         sel_control = ir == `APRON_JTAG_IR_CONTROL;
  wire                         sel_bus = ir == `APRON_JTAG_IR_BUS;
  wire                         sel_runctl = ir == `APRON_JTAG_IR_RUNCTL;
  wire                         link_up = !lr_tck;

  // ---------------------------------------------------------------- state
  reg  [          SHIFT_W-1:0] shift_reg;
  reg  [          SHIFT_W-1:0] shift_next;
  reg                          busy_sticky_reg;
  reg                          busy_sticky_next;
  reg                          bus_err_sticky_reg;
  reg                          bus_err_sticky_next;
  reg                          link_rst_sticky_reg;
  reg                          link_rst_sticky_next;
  reg                          outstanding_reg;
  reg                          outstanding_next;
  reg                          write_reg;
  reg                          write_next;
  reg                          done_reg;
  reg                          done_next;
  reg  [                  1:0] resp_reg;
  reg  [                  1:0] resp_next;
  reg  [                 31:0] data_reg;
  reg  [                 31:0] data_next;
  reg  [           ADDR_W-1:0] addr_reg;
  reg  [           ADDR_W-1:0] addr_next;
  reg                          sts_valid_reg;
  reg                          sts_valid_next;
  reg  [`APRON_JTAG_STS_W-1:0] sts_reg;
  reg  [`APRON_JTAG_STS_W-1:0] sts_next;

  // ---------------------------------------------------------------- updates
  wire [ `APRON_JTAG_OP_W-1:0] bus_op = shift_reg[`APRON_JTAG_OP_W-1:0];
  wire [                 31:0] bus_data = shift_reg[`APRON_JTAG_BUS_DATA_LSB+:32];
  wire [           ADDR_W-1:0] bus_addr = shift_reg[`APRON_JTAG_BUS_ADDR_LSB+:ADDR_W];
  wire                         bus_is_write = bus_op == `APRON_JTAG_OP_WRITE;
  wire                         bus_is_access = (bus_op == `APRON_JTAG_OP_READ) || bus_is_write;
  wire                         bus_update = update_dr && sel_bus && bus_is_access;
  wire                         bus_start = bus_update && link_up && !outstanding_reg && !req_busy;
  wire                         control_update = update_dr && sel_control;
  wire                         runctl_update = update_dr && sel_runctl;
  wire                         rsp_take = rsp_valid && outstanding_reg && link_up;
  wire                         refused = (bus_update && !bus_start) || (runctl_update && !cmd_send);

  assign req_send = bus_start;
  assign req_word = {bus_addr, bus_data, bus_is_write};
  assign cmd_send = runctl_update && link_up && !cmd_busy;
  // {STEP_COUNT, TRIG_MASK, CLEAR, SET_MASK, STEP, RESUME, HALT}, straight from the DR fields
  assign cmd_word = {
    shift_reg[`APRON_JTAG_RC_STEPS_LSB+:`APRON_JTAG_STEP_W],
    shift_reg[`APRON_JTAG_RC_MASK_LSB+:8],
    shift_reg[`APRON_JTAG_RC_CLEAR:`APRON_JTAG_RC_HALT]
  };

  // ---------------------------------------------------------------- captures
  wire [31:0] control_capture = {
    8'd0,
    link_up,
    link_rst_sticky_reg,
    bus_err_sticky_reg,
    busy_sticky_reg,
    NUM_TRIG_FIELD,
    ADDR_W_FIELD,
    `APRON_JTAG_VERSION
  };
  wire [BUS_W-1:0] bus_capture = {
    addr_reg, data_reg, resp_reg, outstanding_reg, resp_reg[1], done_reg
  };
  wire [`APRON_JTAG_RC_STATE_W-1:0] sts_state = sts_reg[`APRON_JTAG_STS_STATE_LSB+:2];
  // The status view is zero until a snapshot arrives, so RUNNING needs STATUS_VALID.
  wire [RUNCTL_W-1:0] runctl_capture = {
    sts_reg[`APRON_JTAG_STS_CYCLE_LSB+:`APRON_JTAG_CYCLE_W],
    sts_reg[`APRON_JTAG_STS_STEPS_LSB+:`APRON_JTAG_STEP_W],
    sts_reg[`APRON_JTAG_STS_MASK_LSB+:8],
    4'd0,
    sts_reg[`APRON_JTAG_STS_INDEX_LSB+:`APRON_JTAG_INDEX_W],
    sts_reg[`APRON_JTAG_STS_CAUSE_LSB+:`APRON_JTAG_CAUSE_W],
    sts_state,
    sts_valid_reg,
    sts_reg[`APRON_JTAG_STS_STEPPING],
    sts_valid_reg && (sts_state == `APRON_JTAG_RUN),
    sts_reg[`APRON_JTAG_STS_HALTED]
  };

  // ---------------------------------------------------------------- shift register
  always @* begin
    shift_next = shift_reg;
    if (capture_dr) begin
      shift_next = {SHIFT_W{1'b0}};
      if (sel_idcode) begin
        shift_next[31:0] = IDCODE;
      end else if (sel_control) begin
        shift_next[31:0] = control_capture;
      end else if (sel_bus) begin
        shift_next[BUS_W-1:0] = bus_capture;
      end else if (sel_runctl) begin
        shift_next[RUNCTL_W-1:0] = runctl_capture;
      end
    end else if (shift_dr) begin
      // tdi enters at the top bit of the selected register's length; BYPASS is bit 0 alone.
      if (sel_idcode || sel_control) begin
        shift_next = ((shift_reg >> 1) & KEEP_32) | ({{(SHIFT_W - 1) {1'b0}}, tdi} << 31);
      end else if (sel_bus) begin
        shift_next = ((shift_reg >> 1) & KEEP_BUS) | ({{(SHIFT_W - 1) {1'b0}}, tdi} << (BUS_W - 1));
      end else if (sel_runctl) begin
        shift_next = ((shift_reg >> 1) & KEEP_RUNCTL)
                   | ({{(SHIFT_W - 1) {1'b0}}, tdi} << (RUNCTL_W - 1));
      end else begin
        shift_next = {{(SHIFT_W - 1) {1'b0}}, tdi};
      end
    end
  end

  assign dr_tdo = shift_reg[0];

  // ---------------------------------------------------------------- CONTROL and BUS state
  always @* begin
    busy_sticky_next     = busy_sticky_reg;
    bus_err_sticky_next  = bus_err_sticky_reg;
    link_rst_sticky_next = link_rst_sticky_reg;
    outstanding_next     = outstanding_reg;
    write_next           = write_reg;
    done_next            = done_reg;
    resp_next            = resp_reg;
    data_next            = data_reg;
    addr_next            = addr_reg;
    sts_valid_next       = sts_valid_reg;
    sts_next             = sts_reg;
    // Clears first, so that a setting event in the same edge wins.
    if (control_update) begin
      if (shift_reg[`APRON_JTAG_CTL_BUSY]) begin
        busy_sticky_next = 1'b0;
      end
      if (shift_reg[`APRON_JTAG_CTL_BUS_ERR]) begin
        bus_err_sticky_next = 1'b0;
      end
      if (shift_reg[`APRON_JTAG_CTL_LINK_RESET]) begin
        link_rst_sticky_next = 1'b0;
      end
    end
    if (refused) begin
      busy_sticky_next = 1'b1;
    end
    if (bus_start) begin
      outstanding_next = 1'b1;
      write_next       = bus_is_write;
      done_next        = 1'b0;
      resp_next        = 2'b00;
      data_next        = bus_is_write ? bus_data : 32'd0;
      addr_next        = bus_addr;
    end
    if (rsp_take) begin
      outstanding_next = 1'b0;
      done_next        = 1'b1;
      resp_next        = rsp_word[1:0];
      if (!write_reg) begin
        data_next = rsp_word[`APRON_JTAG_RSP_W-1:2];
      end
      if (rsp_word[1]) begin
        bus_err_sticky_next = 1'b1;
      end
    end
    if (sts_valid && link_up) begin
      sts_valid_next = 1'b1;
      sts_next       = sts_word;
    end
    // A link reset drops the outstanding access and the status view.
    if (lr_tck) begin
      link_rst_sticky_next = 1'b1;
      outstanding_next     = 1'b0;
      sts_valid_next       = 1'b0;
      sts_next             = {`APRON_JTAG_STS_W{1'b0}};
    end
  end

  always @(posedge tck) begin
    if (tck_rst) begin
      shift_reg           <= {SHIFT_W{1'b0}};
      busy_sticky_reg     <= 1'b0;
      bus_err_sticky_reg  <= 1'b0;
      link_rst_sticky_reg <= 1'b1;
      outstanding_reg     <= 1'b0;
      write_reg           <= 1'b0;
      done_reg            <= 1'b0;
      resp_reg            <= 2'b00;
      data_reg            <= 32'd0;
      addr_reg            <= {ADDR_W{1'b0}};
      sts_valid_reg       <= 1'b0;
      sts_reg             <= {`APRON_JTAG_STS_W{1'b0}};
    end else begin
      shift_reg           <= shift_next;
      busy_sticky_reg     <= busy_sticky_next;
      bus_err_sticky_reg  <= bus_err_sticky_next;
      link_rst_sticky_reg <= link_rst_sticky_next;
      outstanding_reg     <= outstanding_next;
      write_reg           <= write_next;
      done_reg            <= done_next;
      resp_reg            <= resp_next;
      data_reg            <= data_next;
      addr_reg            <= addr_next;
      sts_valid_reg       <= sts_valid_next;
      sts_reg             <= sts_next;
    end
  end

endmodule
