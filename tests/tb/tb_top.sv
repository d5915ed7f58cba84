// Top-level testbench of apron-trace: the core model (or a directed tap script) drives the
// tap over DPI, the testbench drives ts_value and trig_in, the monitor reference predicts every
// output, and violation_pulse, trigger, irq and every stream beat are compared with the DUT
// cycle by cycle. An AXI4-Lite driver, an AXI4-Stream sink with tready patterns and a record
// decoder complete the bench.

module tb_top #(
    parameter int XLEN         = 32,
    parameter int NREGS        = 32,
    parameter int SB_SIZE      = 2,
    parameter int EPOCH_W      = 1,
    parameter int BYPASS       = 0,
    parameter int REDIRECT_LAT = 1,
    parameter int TDATA_WIDTH  = 128,
    parameter int FIFO_DEPTH   = 16,
    parameter int EXT_TIMEBASE = 0,
    parameter int SB_SPARE     = 2
);

  // ------------------------------------------------------------------ DPI
  import "DPI-C" function int tb_setup(
    input string elf,
    input string script,
    input int xlen,
    input int nregs,
    input int sb_size,
    input int epoch_w,
    input int bypass,
    input int redirect_lat,
    input int tdata_width,
    input int fifo_depth,
    input int ext_timebase,
    input int sb_spare,
    input int stages,
    input int mem_lat,
    input int seed
  );
  import "DPI-C" function string tb_setup_error();
  import "DPI-C" function void tb_next_pins(input int source);
  import "DPI-C" function longint tb_pin(input int index);
  import "DPI-C" function void tb_override_pipe_empty(input int value);
  import "DPI-C" function void tb_set_ts_value(input longint value);
  import "DPI-C" function void tb_set_trig_in(input int value);
  import "DPI-C" function int tb_script_index();
  import "DPI-C" function int tb_script_len();
  import "DPI-C" function int tb_script_tready(input int index);
  import "DPI-C" function int tb_script_expect_count();
  import "DPI-C" function int tb_script_expect(
    input  int i,
    output int pin_index
  );
  import "DPI-C" function int tb_script_checkpoint_count();
  import "DPI-C" function int tb_script_checkpoint(
    input  int i,
    output int mask,
    output int value
  );
  import "DPI-C" function int tb_script_checkpoint_reg(
    input  int i,
    output int addr,
    output int mask,
    output int value
  );
  import "DPI-C" function int tb_script_checkpoint_kind(input int i);
  import "DPI-C" function longint tb_script_figure(input string name);
  import "DPI-C" function void tb_script_request_length(input int cycles);
  import "DPI-C" function void tb_ref_reset_cycle();
  import "DPI-C" function void tb_ref_step(
    input int tready,
    input int first_after_reset
  );
  import "DPI-C" function longint tb_ref_out(input int index);
  import "DPI-C" function int tb_ref_tdata(input int word);
  import "DPI-C" function int tb_ref_read(
    input  int addr,
    output int data
  );
  import "DPI-C" function int tb_ref_write(
    input int addr,
    input int data,
    input int strb
  );
  import "DPI-C" function longint tb_ref_info(input int index);
  import "DPI-C" function int tb_core_done();
  import "DPI-C" function longint tb_core_retired();
  import "DPI-C" function longint tb_core_cycle();
  import "DPI-C" function string tb_core_error();
  import "DPI-C" function int tb_arm_faults(input string spec);
  import "DPI-C" function void tb_random_faults(
    input int count,
    input longint first_cycle
  );
  import "DPI-C" function void tb_random_tick();
  import "DPI-C" function int tb_fault_count();
  import "DPI-C" function longint tb_fault_field(
    input int index,
    input int field
  );
  import "DPI-C" function string tb_fault_name(input int kind);
  import "DPI-C" function int tb_inject_plan(
    input string plan,
    input int mode,
    input string detect_path
  );
  import "DPI-C" function void tb_detect_note(
    input int index,
    input longint at,
    input longint seen
  );
  import "DPI-C" function int tb_detect_write(input string path);
  // the core model runs its program this many times (+passes=N, for longer clean runs)
  import "DPI-C" function void core_set_passes(input int passes);
  // percent of the redirect-pending cycles in which decode holds an old-epoch instruction, kept
  // through the target fetch, so that it issues at pipe_empty (+hold_stale=N, 0 by default)
  import "DPI-C" function void core_set_hold_stale(input int percent);
  // the core's front end stalls around a monitor reset, as in a debug halt: decode and fetch
  // wait through the reset and until the pipe has drained, then resume at drawn offsets
  import "DPI-C" function void core_stall_front_end(input int min_cycles);

  // ------------------------------------------------------------------ constants
  localparam int SRC_IDLE = 0, SRC_CORE = 1, SRC_SCRIPT = 2;
  // what a script checkpoint does (tb_scripts.h)
  localparam int CHECK_READ = 0, CHECK_WRITE = 1, CHECK_RESET = 2;
  localparam int TR_HIGH = 0, TR_RANDOM = 1, TR_BURST = 2, TR_LONG = 3, TR_SCRIPT = 4;
  localparam int REC_START = 1, REC_RETIRE = 2, REC_KILLED = 3, REC_VIOLATION = 4;
  localparam int REC_EXTENSION = 5, REC_MARKER = 6, REC_END = 7;
  localparam int ST_OFF = 0, ST_WAIT = 1, ST_ARMED = 2, ST_FROZEN = 3;
  localparam bit [1:0] OKAY = 2'b00, SLVERR = 2'b10;

  localparam bit [11:0] A_ID = 12'h000, A_VERSION = 12'h004, A_PARAM = 12'h008;
  localparam bit [11:0] A_CTRL = 12'h010, A_MODE = 12'h014, A_STATUS = 12'h018;
  localparam bit [11:0] A_IRQ_ENABLE = 12'h020, A_IRQ_STATUS = 12'h024;
  localparam bit [11:0] A_CAP_CYCLE_LO = 12'h030, A_CAP_CYCLE_HI = 12'h034;
  localparam bit [11:0] A_CAP_PC_LO = 12'h038, A_CAP_PC_HI = 12'h03C;
  localparam bit [11:0] A_CAP_INSTR = 12'h040, A_CAP_CLASS = 12'h044, A_STICKY = 12'h050;
  localparam bit [11:0] A_COUNT0 = 12'h060, A_COUNT7 = 12'h07C;
  localparam bit [11:0] A_CYCLE_LO = 12'h080, A_CYCLE_HI = 12'h084;
  localparam bit [11:0] A_RETIRED_LO = 12'h088, A_RETIRED_HI = 12'h08C;
  localparam bit [11:0] A_DROPPED_LO = 12'h090, A_DROPPED_HI = 12'h094;
  localparam bit [11:0] A_RECORDS_LO = 12'h098, A_RECORDS_HI = 12'h09C;

  localparam int NCLASSES = 8;
  localparam bit [31:0] MODE_RESET = 32'h0000_02FF;
  localparam bit [3:0] IRQ_ALL = 4'hF;
  localparam int STATUS_TS_STEP = 6;
  localparam bit [31:0] CTRL_CLEAR_TS_STEP = 32'h8;
  localparam bit [31:0] VERSION_WORD = 32'h0001_0100;
  localparam bit [31:0] PARAM_WORD = {
    7'd0,
    4'(SB_SPARE),
    1'(EXT_TIMEBASE),
    6'(FIFO_DEPTH),
    1'(TDATA_WIDTH == 256),
    2'(REDIRECT_LAT),
    2'(BYPASS),
    3'(EPOCH_W),
    4'(SB_SIZE),
    1'(NREGS == 16),
    1'(XLEN == 64)
  };

  // ------------------------------------------------------------------ DUT
  logic                   clk;
  logic                   rst_n;
  logic                   tap_fetch_valid;
  logic [       XLEN-1:0] tap_fetch_pc;
  logic [    EPOCH_W-1:0] tap_fetch_epoch;
  logic                   tap_decode_fire;
  logic [       XLEN-1:0] tap_decode_pc;
  logic [           31:0] tap_decode_instr;
  logic [    EPOCH_W-1:0] tap_decode_epoch;
  logic                   tap_exec_fire;
  logic                   tap_exec_kill;
  logic                   tap_exec_redirect;
  logic [       XLEN-1:0] tap_exec_target;
  logic                   tap_wb_en;
  logic [            4:0] tap_wb_rd;
  logic [       XLEN-1:0] tap_wb_data;
  logic                   tap_dmem_valid;
  logic                   tap_dmem_write;
  logic                   tap_pipe_empty;
  logic [           63:0] ts_value;
  logic                   trig_in;
  logic                   s_axil_awvalid;
  logic                   s_axil_awready;
  logic [           11:0] s_axil_awaddr;
  logic [            2:0] s_axil_awprot;
  logic                   s_axil_wvalid;
  logic                   s_axil_wready;
  logic [           31:0] s_axil_wdata;
  logic [            3:0] s_axil_wstrb;
  logic                   s_axil_bvalid;
  logic                   s_axil_bready;
  logic [            1:0] s_axil_bresp;
  logic                   s_axil_arvalid;
  logic                   s_axil_arready;
  logic [           11:0] s_axil_araddr;
  logic [            2:0] s_axil_arprot;
  logic                   s_axil_rvalid;
  logic                   s_axil_rready;
  logic [           31:0] s_axil_rdata;
  logic [            1:0] s_axil_rresp;
  logic                   m_axis_tvalid;
  logic                   m_axis_tready;
  logic [TDATA_WIDTH-1:0] m_axis_tdata;
  logic                   m_axis_tlast;
  logic [            7:0] violation_pulse;
  logic                   irq;
  logic                   trigger;

  apron_trace #(
      .XLEN        (XLEN),
      .NREGS       (NREGS),
      .SB_SIZE     (SB_SIZE),
      .EPOCH_W     (EPOCH_W),
      .BYPASS      (BYPASS),
      .REDIRECT_LAT(REDIRECT_LAT),
      .TDATA_WIDTH (TDATA_WIDTH),
      .FIFO_DEPTH  (FIFO_DEPTH),
      .EXT_TIMEBASE(EXT_TIMEBASE),
      .SB_SPARE    (SB_SPARE)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .tap_fetch_valid  (tap_fetch_valid),
      .tap_fetch_pc     (tap_fetch_pc),
      .tap_fetch_epoch  (tap_fetch_epoch),
      .tap_decode_fire  (tap_decode_fire),
      .tap_decode_pc    (tap_decode_pc),
      .tap_decode_instr (tap_decode_instr),
      .tap_decode_epoch (tap_decode_epoch),
      .tap_exec_fire    (tap_exec_fire),
      .tap_exec_kill    (tap_exec_kill),
      .tap_exec_redirect(tap_exec_redirect),
      .tap_exec_target  (tap_exec_target),
      .tap_wb_en        (tap_wb_en),
      .tap_wb_rd        (tap_wb_rd),
      .tap_wb_data      (tap_wb_data),
      .tap_dmem_valid   (tap_dmem_valid),
      .tap_dmem_write   (tap_dmem_write),
      .tap_pipe_empty   (tap_pipe_empty),
      .ts_value         (ts_value),
      .trig_in          (trig_in),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tlast     (m_axis_tlast),
      .violation_pulse  (violation_pulse),
      .irq              (irq),
      .trigger          (trigger)
  );

  // ------------------------------------------------------------------ configuration
  string test_name;
  string elf_path;
  string script_name;
  string fault_spec;
  string tready_name;
  int core_stages;
  int mem_latency;
  int seed;
  int random_fault_count;
  longint max_cycles;
  int verbose;
  bit expect_clean;
  bit expect_detect;
  bit poll_enable;
  bit register_ops;
  bit session_ops;
  bit reset_ops;
  // arming stimulus of a program run: a disable and enable pair (or, with arm_resets, a monitor
  // reset of 1 to 3 cycles) after every up to arm_toggle_gap cycles, half of them right after a
  // taken redirect on the pins
  int arm_toggle_gap;
  int program_passes;
  int hold_stale_percent;
  bit arm_resets;
  int reset_stall_percent;  // of the monitor resets, those with a front-end stall (+reset_stall=N)
  longint arm_reset_stalls;
  longint arm_toggles;
  longint arm_toggles_at_redirect;
  longint arm_resets_done;
  longint arm_resets_at_redirect;
  int fuzz_cycles;
  bit has_mode;
  bit [31:0] mode_value;
  bit [31:0] irq_enable_value;
  longint action_cycle;
  longint tail_cycles;
  // the shared timebase and the cross-trigger input
  bit [63:0] ts_base;  // ts_value driven in the first cycle of the run
  longint ts_step_at;  // monitor cycle whose driven ts_value steps by ts_step instead of 1
  bit [63:0] ts_step;
  int ts_glitch_rate;  // per mille of cycles with a random bad step
  int trig_rate;  // per mille of cycles with a random trig_in pulse
  bit ts_clear_race;  // time a bad step into the cycle of a CLEAR_TS_STEP write
  bit ts_glitch_on_clear;
  bit bready_next;  // s_axil_bready as driven for the next cycle

  // ------------------------------------------------------------------ engine state
  longint mon_cycle;  // cycle number since the last reset (valid while rst_n is high)
  longint total_cycles;
  bit first_after_reset;
  int reset_left;
  int pin_source;
  bit core_started;
  longint core_offset;  // monitor cycle of a core pin cycle = core cycle + core_offset
  bit core_offset_valid;
  int tready_mode;
  bit drain_mode;
  int tready_phase_left;
  bit tready_phase_low;
  int unsigned rng_state;
  int ref_state;
  int ref_fifo_level;
  int ref_max_level;
  bit ref_out_valid;
  bit ref_drops_waiting;
  bit ref_end_waiting;
  longint ref_dropped_retires;
  longint ref_violation_cycles;
  bit hold_pipe_busy;  // idle pins with pipe_empty low (nothing arms)
  bit empty_on_ctrl_write;  // ... except in the cycle a CTRL write is performed
  bit ctrl_write_next;
  longint last_ctrl_write_cycle;

  // history per monitor cycle (for detection, the core cross-check and reports)
  byte unsigned hist_pulse[];
  byte unsigned hist_ref_raw[];
  // [0] checking-active, [1] untracked mode, [2] masked-out class present, [3] RAW paused
  byte unsigned hist_ref_flags[];
  byte unsigned hist_pins[];  // [0] fire without kill, [1] fire with kill, [2] pipe_empty
  bit [63:0] hist_ts[];  // ts_value driven in each monitor cycle
  // per cycle since the start of the run (monitor resets included), for the script's pulses
  int hist_script_pin[];  // script pin index driven in that cycle, -1 for none
  byte unsigned hist_run_pulse[];  // violation_pulse of that cycle
  bit hist_run_compared[];  // rst_n was high and the outputs were compared

  // shared timebase
  bit [63:0] ts_now;  // ts_value driven in the current cycle
  longint ts_glitch_last;  // last monitor cycle whose driven ts_value did not step by one
  longint ts_glitches;
  longint arm_cycles[$];  // arming cycles of the reference whose START is still to come
  longint trig_pulses;
  longint dut_triggers;
  longint cross_triggers;  // accepted by the reference (active, TRIG_IN_EN)
  longint ts_clears_kept;  // a bad step in the cycle of CLEAR_TS_STEP
  longint script_base;  // monitor cycle that drove the script's pin index 0
  bit [63:0] session_start_ts;  // the START's absolute cycle of the session on the stream

  // ------------------------------------------------------------------ random numbers
  function automatic int unsigned rnd();
    int unsigned x = rng_state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    rng_state = x;
    return x;
  endfunction

  function automatic int rnd_range(int lo, int hi);
    int unsigned span = hi - lo + 1;
    return lo + int'(rnd() % span);
  endfunction

  // ------------------------------------------------------------------ AXI4-Lite driver
  // Reads and writes run on their own channels. In the pipelined mode a write presents AW and
  // W while the previous one still waits for its B response, and the reads overlap the writes.
  typedef struct {
    bit        is_write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
    int        id;
  } bus_op_t;

  bus_op_t write_queue   [$];
  bus_op_t read_queue    [$];
  bus_op_t write_accepted[$];  // AW and W taken, not yet performed
  bus_op_t read_accepted [$];  // AR taken, R not yet taken
  bus_op_t write_op, read_op;  // on the AW/W and AR channels
  bus_op_t performed_op;  // the write whose B response is awaited
  bit write_presenting, read_presenting;
  bit [33:0] bus_result    [int];  // id: {resp, data}
  int        bus_next_id;
  bit        bus_pipelined;
  bit        bus_pause;
  int aw_delay, w_delay, ar_delay;
  bit aw_sent, w_sent, ar_sent;
  // the slave's holding registers as the specification defines them
  bit aw_held, w_held, b_waiting, r_waiting;
  bit [11:0] held_addr;
  bit [31:0] held_data;
  bit [ 3:0] held_strb;
  bit [1:0] expected_bresp, expected_rresp;
  bit     [31:0] expected_rdata;
  longint        bus_ops_done;

  function automatic bit bus_idle();
    return write_queue.size() == 0 && read_queue.size() == 0 && !write_presenting &&
           !read_presenting && write_accepted.size() == 0 && read_accepted.size() == 0 &&
           !b_waiting && !r_waiting && !aw_held && !w_held;
  endfunction

  task automatic axil_write(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb,
                            output bit [1:0] resp);
    bus_op_t o;
    o.is_write = 1;
    o.addr = addr;
    o.data = data;
    o.strb = strb;
    o.id = ++bus_next_id;
    write_queue.push_back(o);
    while (!bus_result.exists(o.id)) @(negedge clk);
    resp = bus_result[o.id][33:32];
    bus_result.delete(o.id);
  endtask

  task automatic axil_read(input bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    bus_op_t o;
    o.is_write = 0;
    o.addr = addr;
    o.data = 0;
    o.strb = 0;
    o.id = ++bus_next_id;
    read_queue.push_back(o);
    while (!bus_result.exists(o.id)) @(negedge clk);
    data = bus_result[o.id][31:0];
    resp = bus_result[o.id][33:32];
    bus_result.delete(o.id);
  endtask

  task automatic write_ok(input bit [11:0] addr, input bit [31:0] data);
    bit [1:0] resp;
    axil_write(addr, data, 4'hF, resp);
    if (resp !== OKAY)
      $fatal(1, "cycle %0d: write of 0x%03h: BRESP expected OKAY got %b", mon_cycle, addr, resp);
  endtask

  task automatic read_value(input bit [11:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    axil_read(addr, data, resp);
    if (resp !== OKAY)
      $fatal(1, "cycle %0d: read of 0x%03h: RRESP expected OKAY got %b", mon_cycle, addr, resp);
  endtask

  // One cycle of the bus: checks the slave against the specification's protocol, hands the
  // performed accesses to the reference in their own cycle, and drives the next cycle.
  task automatic bus_cycle();
    bit aw_hs = s_axil_awvalid && s_axil_awready;
    bit w_hs = s_axil_wvalid && s_axil_wready;
    bit b_hs = s_axil_bvalid && s_axil_bready;
    bit ar_hs = s_axil_arvalid && s_axil_arready;
    bit r_hs = s_axil_rvalid && s_axil_rready;
    int data;
    if (s_axil_awready !== !aw_held)
      $fatal(
          1, "cycle %0d: s_axil_awready expected %0b got %b", mon_cycle, !aw_held, s_axil_awready
      );
    if (s_axil_wready !== !w_held)
      $fatal(1, "cycle %0d: s_axil_wready expected %0b got %b", mon_cycle, !w_held, s_axil_wready);
    if (s_axil_bvalid !== b_waiting)
      $fatal(
          1, "cycle %0d: s_axil_bvalid expected %0b got %b", mon_cycle, b_waiting, s_axil_bvalid
      );
    if (s_axil_arready !== !r_waiting)
      $fatal(
          1, "cycle %0d: s_axil_arready expected %0b got %b", mon_cycle, !r_waiting, s_axil_arready
      );
    if (s_axil_rvalid !== r_waiting)
      $fatal(
          1, "cycle %0d: s_axil_rvalid expected %0b got %b", mon_cycle, r_waiting, s_axil_rvalid
      );
    if (b_waiting && s_axil_bresp !== expected_bresp)
      $fatal(
          1,
          "cycle %0d: s_axil_bresp (write 0x%03h) expected %b got %b",
          mon_cycle,
          performed_op.addr,
          expected_bresp,
          s_axil_bresp
      );
    if (r_waiting && (s_axil_rresp !== expected_rresp || s_axil_rdata !== expected_rdata))
      $fatal(
          1,
          "cycle %0d: read 0x%03h: rresp/rdata expected %b/%08h got %b/%08h",
          mon_cycle,
          read_accepted[0].addr,
          expected_rresp,
          expected_rdata,
          s_axil_rresp,
          s_axil_rdata
      );
    // a read is performed in its AR handshake cycle, before this cycle's write takes effect
    if (ar_hs) begin
      expected_rresp = 2'(tb_ref_read(int'(s_axil_araddr), data));
      expected_rdata = data;
    end
    // a write is performed in the first cycle with address and data held and no B waiting
    if (aw_held && w_held && !b_waiting) begin
      expected_bresp = 2'(tb_ref_write(int'(held_addr), int'(held_data), int'(held_strb)));
      if (held_addr[11:2] == A_CTRL[11:2]) last_ctrl_write_cycle = mon_cycle;
      if (verbose > 0)
        $display(
            "cycle %0d: write 0x%03h <= %08h strb %b resp %b",
            mon_cycle,
            held_addr,
            held_data,
            held_strb,
            expected_bresp
        );
      if (write_accepted.size() == 0)
        $fatal(1, "cycle %0d: a write performed that was never sent", mon_cycle);
      performed_op = write_accepted.pop_front();
      aw_held = 0;
      w_held = 0;
      b_waiting = 1;
    end
    if (b_hs) begin
      b_waiting = 0;
      bus_result[performed_op.id] = {s_axil_bresp, 32'h0};
      bus_ops_done++;
    end
    if (r_hs) begin
      bus_op_t done = read_accepted.pop_front();
      r_waiting = 0;
      bus_result[done.id] = {s_axil_rresp, s_axil_rdata};
      bus_ops_done++;
      if (verbose > 1)
        $display(
            "cycle %0d: read 0x%03h = %08h resp %b",
            mon_cycle,
            done.addr,
            s_axil_rdata,
            s_axil_rresp
        );
    end
    if (ar_hs) begin
      r_waiting = 1;
      read_accepted.push_back(read_op);
      read_presenting = 0;
    end
    if (aw_hs) begin
      aw_held   = 1;
      held_addr = s_axil_awaddr;
      aw_sent   = 1;
    end
    if (w_hs) begin
      w_held = 1;
      held_data = s_axil_wdata;
      held_strb = s_axil_wstrb;
      w_sent = 1;
    end
    if (write_presenting && aw_sent && w_sent) begin
      write_accepted.push_back(write_op);
      write_presenting = 0;
    end
    ctrl_write_next = aw_held && w_held && !b_waiting && held_addr[11:2] == A_CTRL[11:2];
  endtask

  task automatic bus_drive_next();
    if (!write_presenting && write_queue.size() > 0 &&
        (bus_pipelined || (write_accepted.size() == 0 && !b_waiting))) begin
      write_op = write_queue.pop_front();
      write_presenting = 1;
      aw_sent = 0;
      w_sent = 0;
      aw_delay = rnd_range(0, 3);
      w_delay = rnd_range(0, 3);
    end
    if (!read_presenting && read_queue.size() > 0 &&
        (bus_pipelined || (read_accepted.size() == 0 && !r_waiting))) begin
      read_op = read_queue.pop_front();
      read_presenting = 1;
      ar_sent = 0;
      ar_delay = rnd_range(0, 3);
    end
    if (write_presenting) begin
      s_axil_awvalid <= !aw_sent && aw_delay == 0;
      s_axil_wvalid  <= !w_sent && w_delay == 0;
      if (aw_delay > 0) aw_delay--;
      if (w_delay > 0) w_delay--;
      s_axil_awaddr <= write_op.addr;
      s_axil_wdata  <= write_op.data;
      s_axil_wstrb  <= write_op.strb;
    end else begin
      s_axil_awvalid <= 0;
      s_axil_wvalid  <= 0;
    end
    if (read_presenting) begin
      s_axil_arvalid <= ar_delay == 0;
      if (ar_delay > 0) ar_delay--;
      s_axil_araddr <= read_op.addr;
    end else begin
      s_axil_arvalid <= 0;
    end
    bready_next = (rnd() % 100) < 60;
    s_axil_bready <= bready_next;
    s_axil_rready <= (rnd() % 100) < 60;
    s_axil_awprot <= 3'(rnd());
    s_axil_arprot <= 3'(rnd());
  endtask

  task automatic bus_reset();
    if (!bus_idle())
      $fatal(
          1,
          "cycle %0d: monitor reset with a bus access in progress (test sequence error)",
          mon_cycle
      );
  endtask

  // Reads in the background while the sequence writes: both channels busy at once.
  bit reader_run;

  task automatic background_reader();
    bit [31:0] data;
    bit [11:0] targets[6] = '{
        A_STATUS,
        A_IRQ_STATUS,
        A_STICKY,
        A_RETIRED_LO,
        A_CAP_CLASS,
        A_CYCLE_LO
    };
    while (reader_run) begin
      wait_cycles(rnd_range(1, 12));
      if (reader_run && !bus_pause) read_value(targets[rnd()%6], data);
    end
  endtask

  task automatic wait_bus_idle();
    bus_pause = 1;
    while (!bus_idle()) @(negedge clk);
  endtask

  task automatic start_background_reader();
    if (!bus_pipelined) return;
    reader_run = 1;
    fork
      background_reader();
    join_none
  endtask

  task automatic stop_background_reader();
    reader_run = 0;
    wait_bus_idle();
    bus_pause = 0;
  endtask

  // ------------------------------------------------------------------ stream sink and decoder
  longint beats;
  longint rec_count            [8];
  longint stream_event_cycle;
  bit     stream_in_session;
  longint sessions;
  longint retire_records;
  longint marker_count_sum;
  longint first_marker_count;
  longint first_marker_elapsed;
  longint last_retire_delta;
  int     first_end_reason;
  longint start_cycles         [$];
  int     end_reasons          [$];
  longint end_cycles           [$];
  longint session_start_mon;
  longint beat_run;
  longint longest_beat_run;

  // +retire_log=FILE: one line per RETIRE record as decoded, for the comparison with an ISS
  int     retire_log_fd;
  string  retire_log_path;
  initial begin
    retire_log_fd = 0;
    if ($value$plusargs("retire_log=%s", retire_log_path)) begin
      retire_log_fd = $fopen(retire_log_path, "w");
      if (retire_log_fd == 0) $fatal(1, "cannot open +retire_log=%s", retire_log_path);
    end
  end
  final if (retire_log_fd != 0) $fclose(retire_log_fd);

  task automatic decode_beat(input bit [255:0] rec, input bit last);
    int     rtype = int'(rec[3:0]);
    longint delta = longint'(rec[31:16]);
    longint wide = longint'(rec[127:64]);
    longint event_cycle;
    rec_count[rtype&7]++;
    beats++;
    case (rtype)
      REC_START: begin
        // with EXT_TIMEBASE the absolute cycle is the shared time at which the core drove the
        // pins of the arming cycle; the stream's own accounting stays in monitor cycles
        if (EXT_TIMEBASE != 0) begin
          longint arm;
          if (arm_cycles.size() == 0)
            $fatal(1, "cycle %0d: START record with no arming cycle left", mon_cycle);
          arm = arm_cycles.pop_front();
          if (arm < 1 || rec[127:64] !== hist_ts[arm-1])
            $fatal(
                1,
                "cycle %0d: START of arming cycle %0d: absolute cycle expected %h (ts_value of cycle %0d) got %h",
                mon_cycle,
                arm,
                (arm >= 1) ? hist_ts[arm-1] : 64'h0,
                arm - 1,
                rec[127:64]
            );
          wide = arm;
        end else if (arm_cycles.size() > 0) begin
          void'(arm_cycles.pop_front());
        end
        if (rec[63:32] !== PARAM_WORD)
          $fatal(
              1,
              "cycle %0d: START parameter word expected %08h got %08h",
              mon_cycle,
              PARAM_WORD,
              rec[63:32]
          );
        stream_event_cycle = wide;
        stream_in_session  = 1;
        session_start_mon  = wide;
        session_start_ts   = rec[127:64];
        sessions++;
        start_cycles.push_back(wide);
        if (wide + 1 > mon_cycle)
          $fatal(
              1,
              "cycle %0d: START of event cycle %0d on the stream before cycle %0d",
              mon_cycle,
              wide,
              wide + 1
          );
        if (wide == 0 || (hist_pins[wide-1] & 8'h4) == 0)
          $fatal(
              1,
              "cycle %0d: START at event cycle %0d without pipe_empty on the pins of cycle %0d",
              mon_cycle,
              wide,
              wide - 1
          );
      end
      REC_RETIRE, REC_KILLED, REC_VIOLATION, REC_EXTENSION: begin
        if (!stream_in_session)
          $fatal(1, "cycle %0d: record type %0d outside a session", mon_cycle, rtype);
        stream_event_cycle += delta;
        if (rtype == REC_RETIRE) begin
          retire_records++;
          last_retire_delta = delta;
          // rd is the instruction's own field, INSTR[11:7]
          if (retire_log_fd != 0)
            $fdisplay(
                retire_log_fd,
                "RETIRE pc=%016h instr=%08h wb=%0d rd=%0d data=%016h",
                64'(rec[64+:XLEN]),
                rec[63:32],
                rec[13],
                rec[43:39],
                64'(rec[64+XLEN+:XLEN])
            );
          // the core drove a completion without kill one cycle before the event cycle
          if ((hist_pins[stream_event_cycle-1] & 8'h1) == 0)
            $fatal(
                1,
                "cycle %0d: RETIRE at event cycle %0d but the pins of cycle %0d hold no completion without kill",
                mon_cycle,
                stream_event_cycle,
                stream_event_cycle - 1
            );
        end
        if (rtype == REC_KILLED) begin
          if ((hist_pins[stream_event_cycle-1] & 8'h2) == 0)
            $fatal(
                1,
                "cycle %0d: KILLED at event cycle %0d but the pins of cycle %0d hold no killed completion",
                mon_cycle,
                stream_event_cycle,
                stream_event_cycle - 1
            );
        end
        if (rtype == REC_EXTENSION && delta != 65535)
          $fatal(1, "cycle %0d: EXTENSION delta expected 65535 got %0d", mon_cycle, delta);
      end
      REC_MARKER: begin
        if (!stream_in_session) $fatal(1, "cycle %0d: MARKER outside a session", mon_cycle);
        stream_event_cycle += wide;
        marker_count_sum += longint'(rec[63:32]);
        if (first_marker_count < 0) begin
          first_marker_count   = longint'(rec[63:32]);
          first_marker_elapsed = wide;
        end
      end
      REC_END: begin
        if (!stream_in_session) $fatal(1, "cycle %0d: END outside a session", mon_cycle);
        if (!last) $fatal(1, "cycle %0d: END record without tlast", mon_cycle);
        stream_event_cycle += wide;
        stream_in_session = 0;
        end_cycles.push_back(stream_event_cycle);
        if (first_end_reason < 0) first_end_reason = int'(rec[7:4]);
        end_reasons.push_back(int'(rec[7:4]));
      end
      default: $fatal(1, "cycle %0d: record of type %0d", mon_cycle, rtype);
    endcase
    // cycle accounting on the shared axis: start time plus the own-cycle counts is the shared
    // time of each record's event cycle, while ts_value steps by one
    if (EXT_TIMEBASE != 0 && rtype != REC_START && ts_glitch_last < session_start_mon - 1 &&
        stream_event_cycle >= 1 &&
        session_start_ts + 64'(stream_event_cycle - session_start_mon) !== hist_ts[stream_event_cycle-1])
      $fatal(
          1,
          "cycle %0d: record type %0d: shared time %h + %0d own cycles is not ts_value %h of its pins",
          mon_cycle,
          rtype,
          session_start_ts,
          stream_event_cycle - session_start_mon,
          hist_ts[stream_event_cycle-1]
      );
    if (rtype != REC_START && stream_event_cycle + 2 > mon_cycle)
      $fatal(
          1,
          "cycle %0d: record of event cycle %0d on the stream before cycle %0d",
          mon_cycle,
          stream_event_cycle,
          stream_event_cycle + 2
      );
    if (verbose > 1)
      $display(
          "cycle %0d: beat type %0d event cycle %0d tlast %0b data %h",
          mon_cycle,
          rtype,
          stream_event_cycle,
          last,
          rec[TDATA_WIDTH-1:0]
      );
  endtask

  // ------------------------------------------------------------------ per-cycle comparison
  task automatic compare_outputs();
    bit [255:0] expected_data;
    bit [  7:0] expected_pulse = 8'(tb_ref_out(0));
    bit         expected_trigger = 1'(tb_ref_out(1));
    bit         expected_irq = 1'(tb_ref_out(2));
    bit         expected_tvalid = 1'(tb_ref_out(3));
    bit         expected_tlast = 1'(tb_ref_out(4));
    for (int w = 0; w < 8; w++) expected_data[32*w+:32] = 32'(tb_ref_tdata(w));
    if (verbose > 2)
      $display(
          "trace %0d: pins fv%0b df%0b xf%0b k%0b r%0b wb%0b dm%0b pe%0b | pulse %02h/%02h tvalid %b/%0b tready %b tdata %h/%h | ref state %0d level %0d",
          mon_cycle,
          tap_fetch_valid,
          tap_decode_fire,
          tap_exec_fire,
          tap_exec_kill,
          tap_exec_redirect,
          tap_wb_en,
          tap_dmem_valid,
          tap_pipe_empty,
          violation_pulse,
          expected_pulse,
          m_axis_tvalid,
          expected_tvalid,
          m_axis_tready,
          m_axis_tdata,
          expected_data[TDATA_WIDTH-1:0],
          ref_state,
          ref_fifo_level
      );
    if (violation_pulse !== expected_pulse)
      $fatal(
          1,
          "cycle %0d: violation_pulse expected %02h got %02h",
          mon_cycle,
          expected_pulse,
          violation_pulse
      );
    if (trigger !== expected_trigger)
      $fatal(1, "cycle %0d: trigger expected %0b got %b", mon_cycle, expected_trigger, trigger);
    if (irq !== expected_irq)
      $fatal(1, "cycle %0d: irq expected %0b got %b", mon_cycle, expected_irq, irq);
    if (m_axis_tvalid !== expected_tvalid)
      $fatal(
          1,
          "cycle %0d: m_axis_tvalid expected %0b got %b (reference record %h)",
          mon_cycle,
          expected_tvalid,
          m_axis_tvalid,
          expected_data[TDATA_WIDTH-1:0]
      );
    if (expected_tvalid) begin
      if (m_axis_tdata !== expected_data[TDATA_WIDTH-1:0])
        $fatal(
            1,
            "cycle %0d: m_axis_tdata expected %h got %h",
            mon_cycle,
            expected_data[TDATA_WIDTH-1:0],
            m_axis_tdata
        );
      if (m_axis_tlast !== expected_tlast)
        $fatal(
            1,
            "cycle %0d: m_axis_tlast expected %0b got %b",
            mon_cycle,
            expected_tlast,
            m_axis_tlast
        );
    end
    if (mon_cycle < hist_pulse.size()) hist_pulse[mon_cycle] = violation_pulse;
    if (total_cycles < hist_run_pulse.size()) begin
      hist_run_pulse[total_cycles] = violation_pulse;
      hist_run_compared[total_cycles] = 1;
    end
    if (trigger === 1'b1) dut_triggers++;
    if (m_axis_tvalid && m_axis_tready) begin
      bit [255:0] rec = '0;
      rec[TDATA_WIDTH-1:0] = m_axis_tdata;
      decode_beat(rec, m_axis_tlast);
      beat_run++;
      if (beat_run > longest_beat_run) longest_beat_run = beat_run;
    end else begin
      beat_run = 0;
    end
  endtask

  task automatic record_reference_step();
    int raw = int'(tb_ref_info(2));
    int classes = int'(tb_ref_info(3));
    ref_state = int'(tb_ref_info(7));
    ref_fifo_level = int'(tb_ref_info(8));
    ref_out_valid = 1'(tb_ref_info(9));
    ref_drops_waiting = 1'(tb_ref_info(12));
    ref_end_waiting = 1'(tb_ref_info(20));
    if (ref_fifo_level > ref_max_level) ref_max_level = ref_fifo_level;
    if (tb_ref_info(6) != 0 && tb_ref_info(21) == REC_RETIRE) ref_dropped_retires++;
    if (classes != 0) ref_violation_cycles++;
    if (tb_ref_info(1) != 0) arm_cycles.push_back(mon_cycle);
    if (tb_ref_info(22) != 0) cross_triggers++;
    if (tb_ref_info(25) != 0) ts_clears_kept++;
    if (mon_cycle < hist_ref_raw.size()) begin
      hist_ref_raw[mon_cycle] = 8'(raw);
      hist_ref_flags[mon_cycle] = {
        4'd0, 1'(tb_ref_info(27)), 1'(raw != classes), 1'(tb_ref_info(10)), 1'(tb_ref_info(0))
      };
    end
  endtask

  // ------------------------------------------------------------------ tready patterns
  function automatic bit next_tready(longint next_mon);
    bit ready = 1;
    if (drain_mode) return 1;
    case (tready_mode)
      TR_HIGH:   ready = 1;
      TR_RANDOM: ready = (rnd() % 100) < 70;
      TR_BURST: begin
        // low bursts of exactly FIFO_DEPTH cycles, each started with the FIFO empty
        if (tready_phase_low) begin
          ready = 0;
          tready_phase_left--;
          if (tready_phase_left == 0) begin
            tready_phase_low  = 0;
            tready_phase_left = rnd_range(2 * FIFO_DEPTH, 4 * FIFO_DEPTH);
          end
        end else begin
          ready = 1;
          if (tready_phase_left > 0) tready_phase_left--;
          if (tready_phase_left == 0 && ref_fifo_level == 0) begin
            tready_phase_low  = 1;
            tready_phase_left = FIFO_DEPTH;
          end
        end
      end
      TR_LONG: begin
        if (tready_phase_left == 0) begin
          tready_phase_low = !tready_phase_low;
          tready_phase_left = tready_phase_low ? rnd_range(2 * FIFO_DEPTH, 4 * FIFO_DEPTH + 20) :
              rnd_range(10, 3 * FIFO_DEPTH);
        end
        tready_phase_left--;
        ready = !tready_phase_low;
      end
      TR_SCRIPT: ready = 1'(tb_script_tready(tb_script_index()));
      default:   ready = 1;
    endcase
    return ready;
  endfunction

  // ------------------------------------------------------------------ the cycle engine
  task automatic drive_pins(input longint next_mon);
    int source = pin_source;
    longint core_before = tb_core_cycle();
    if (source == SRC_CORE && (next_mon >= 0 || core_started)) begin
      if (!core_started || !core_offset_valid) begin
        core_offset = next_mon - core_before;
        core_offset_valid = next_mon >= 0;
      end
      core_started = 1;
      tb_random_tick();
    end else if (source == SRC_CORE) begin
      source = SRC_IDLE;
    end
    if (source == SRC_SCRIPT && next_mon < 0) source = SRC_IDLE;
    if (source == SRC_SCRIPT && tb_script_index() == 0) script_base = next_mon;
    if (source == SRC_SCRIPT && total_cycles + 1 < hist_script_pin.size())
      hist_script_pin[total_cycles+1] = tb_script_index();
    // the script's tready belongs to the pins it drives in the same cycle
    if (tready_mode == TR_SCRIPT && !drain_mode)
      m_axis_tready <= 1'(tb_script_tready(tb_script_index()));
    tb_next_pins(source);
    if (hold_pipe_busy && source == SRC_IDLE)
      tb_override_pipe_empty(int'(empty_on_ctrl_write && ctrl_write_next));
    tb_set_ts_value(longint'(ts_now));
    if (trig_rate > 0 && int'(rnd() % 1000) < trig_rate) tb_set_trig_in(1);
    if (tb_pin(17) != 0) trig_pulses++;
    trig_in  <= 1'(tb_pin(17));
    ts_value <= 64'(tb_pin(18));
    if (next_mon >= 0 && next_mon < hist_ts.size()) hist_ts[next_mon] = ts_now;
    tap_fetch_valid   <= 1'(tb_pin(0));
    tap_fetch_pc      <= XLEN'(tb_pin(1));
    tap_fetch_epoch   <= EPOCH_W'(tb_pin(2));
    tap_decode_fire   <= 1'(tb_pin(3));
    tap_decode_pc     <= XLEN'(tb_pin(4));
    tap_decode_instr  <= 32'(tb_pin(5));
    tap_decode_epoch  <= EPOCH_W'(tb_pin(6));
    tap_exec_fire     <= 1'(tb_pin(7));
    tap_exec_kill     <= 1'(tb_pin(8));
    tap_exec_redirect <= 1'(tb_pin(9));
    tap_exec_target   <= XLEN'(tb_pin(10));
    tap_wb_en         <= 1'(tb_pin(11));
    tap_wb_rd         <= 5'(tb_pin(12));
    tap_wb_data       <= XLEN'(tb_pin(13));
    tap_dmem_valid    <= 1'(tb_pin(14));
    tap_dmem_write    <= 1'(tb_pin(15));
    tap_pipe_empty    <= 1'(tb_pin(16));
    if (next_mon >= 0 && next_mon < hist_pins.size())
      hist_pins[next_mon] = {
        5'd0,
        1'(tb_pin(16)),
        1'(tb_pin(7) != 0 && tb_pin(8) != 0),
        1'(tb_pin(7) != 0 && tb_pin(8) == 0)
      };
  endtask

  always @(posedge clk) begin
    bit     next_rst_n;
    longint next_mon;
    total_cycles++;
    if (total_cycles > max_cycles)
      $fatal(
          1,
          "watchdog: %0d cycles without the test finishing (monitor cycle %0d, core cycle %0d)",
          total_cycles,
          mon_cycle,
          tb_core_cycle()
      );
    if (!rst_n) begin
      tb_ref_reset_cycle();
      bus_reset();
      ctrl_write_next   = 0;
      first_after_reset = 1;
    end else begin
      compare_outputs();
      bus_cycle();
      tb_ref_step(int'(m_axis_tready), int'(first_after_reset));
      first_after_reset = 0;
      record_reference_step();
    end
    next_rst_n = reset_left == 0;
    if (reset_left > 0) reset_left--;
    if (!next_rst_n) next_mon = -1;
    else if (!rst_n) next_mon = 0;
    else next_mon = mon_cycle + 1;
    if (!next_rst_n && rst_n) begin
      // a monitor reset ends the stream without tlast; cycle numbers restart
      stream_in_session = 0;
      core_offset_valid = 0;
      arm_cycles.delete();
    end
    // ts_value of the next cycle: one step a clock (reset cycles too), with the bad steps asked
    // for; unused and random at EXT_TIMEBASE = 0
    if (EXT_TIMEBASE == 0) begin
      ts_now = ts_now * 64'd6364136223846793005 + 64'd1442695040888963407;
    end else if (total_cycles > 1) begin
      bit [63:0] step;
      step = 64'd1;
      if (next_mon >= 0 && next_mon == ts_step_at) step = ts_step;
      else if (ts_glitch_rate > 0 && int'(rnd() % 1000) < ts_glitch_rate) step = 64'(rnd() % 5);
      if (step != 64'd1) begin
        ts_glitches++;
        ts_glitch_last = (next_mon >= 0) ? next_mon : mon_cycle + 1;
      end
      ts_now = ts_now + step;
    end
    rst_n <= next_rst_n;
    drive_pins(next_mon);
    if (tready_mode != TR_SCRIPT || drain_mode) m_axis_tready <= next_tready(next_mon);
    bus_drive_next();
    // a write held behind a B response taken in the next cycle is performed the cycle after:
    // a bad step now shows in the capture stage exactly then
    if (EXT_TIMEBASE != 0 && ts_glitch_on_clear && next_mon >= 0 && aw_held && w_held &&
        b_waiting && bready_next && held_addr[11:2] == A_CTRL[11:2] && held_strb[0] &&
        held_data[3]) begin
      ts_now = ts_now + 64'd3;
      ts_glitches++;
      ts_glitch_last = next_mon;
      tb_set_ts_value(longint'(ts_now));
      ts_value <= ts_now;
      hist_ts[next_mon] = ts_now;
    end
    if (next_mon >= 0) mon_cycle = next_mon;
  end

  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  // ------------------------------------------------------------------ sequence building blocks
  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_state(input int state, input int limit, input string why);
    int waited = 0;
    while (ref_state != state) begin
      @(negedge clk);
      waited++;
      if (waited > limit) $fatal(1, "cycle %0d: %s: state %0d not reached", mon_cycle, why, state);
    end
  endtask

  // Drains the stream with tready high until the reference holds nothing back.
  task automatic drain_stream();
    int waited = 0;
    drain_mode = 1;
    do begin
      @(negedge clk);
      waited++;
      if (waited > 100000) $fatal(1, "cycle %0d: the stream does not drain", mon_cycle);
    end while (ref_fifo_level != 0 || ref_out_valid || ref_drops_waiting || ref_end_waiting);
    wait_cycles(4);
  endtask

  task automatic check_status_field(input bit [31:0] mask, input bit [31:0] value,
                                    input string what);
    bit [31:0] status;
    read_value(A_STATUS, status);
    if ((status & mask) !== (value & mask))
      $fatal(
          1,
          "cycle %0d: STATUS (%s) expected %08h under mask %08h got %08h",
          mon_cycle,
          what,
          value & mask,
          mask,
          status & mask
      );
  endtask

  // Reads every mapped register; each read is compared with the reference by the engine.
  task automatic read_all_registers();
    bit [31:0] data;
    bit [11:0] lo_hi[12] = '{
        A_CAP_CYCLE_LO,
        A_CAP_CYCLE_HI,
        A_CAP_PC_LO,
        A_CAP_PC_HI,
        A_CYCLE_LO,
        A_CYCLE_HI,
        A_RETIRED_LO,
        A_RETIRED_HI,
        A_DROPPED_LO,
        A_DROPPED_HI,
        A_RECORDS_LO,
        A_RECORDS_HI
    };
    read_value(A_ID, data);
    if (data !== 32'h41505254) $fatal(1, "ID expected 41505254 got %08h", data);
    read_value(A_VERSION, data);
    if (data !== VERSION_WORD) $fatal(1, "VERSION expected %08h got %08h", VERSION_WORD, data);
    read_value(A_PARAM, data);
    if (data !== PARAM_WORD) $fatal(1, "PARAM expected %08h got %08h", PARAM_WORD, data);
    read_value(A_CTRL, data);
    read_value(A_MODE, data);
    read_value(A_STATUS, data);
    read_value(A_IRQ_ENABLE, data);
    read_value(A_IRQ_STATUS, data);
    read_value(A_CAP_INSTR, data);
    read_value(A_CAP_CLASS, data);
    read_value(A_STICKY, data);
    for (int k = 0; k < NCLASSES; k++) read_value(12'(A_COUNT0 + 4 * k), data);
    foreach (lo_hi[k]) read_value(lo_hi[k], data);
  endtask

  // Pre-configures MODE and IRQ_ENABLE: disable, write, enable, wait for the new session.
  task automatic configure_mode();
    write_ok(A_CTRL, 32'h0);
    wait_state(ST_OFF, 50, "disable for MODE");
    write_ok(A_MODE, mode_value);
    write_ok(A_IRQ_ENABLE, irq_enable_value);
    write_ok(A_CTRL, 32'h1);
    wait_state(ST_ARMED, 200, "arming after MODE");
  endtask

  task automatic wait_core_done();
    while (!tb_core_done()) begin
      @(negedge clk);
      if (tb_core_error() != "") $fatal(1, "core model stopped: %s", tb_core_error());
    end
    if (tb_core_error() != "") $fatal(1, "core model stopped: %s", tb_core_error());
  endtask

  // A random register access that keeps the session running: W1C of STICKY and IRQ_STATUS,
  // the CTRL strobes with ENABLE kept, IRQ_ENABLE and partial-strobe writes, any read.
  task automatic random_register_op();
    bit [31:0] data;
    bit [1:0] resp;
    bit [11:0] readable[8] = '{
        A_STATUS,
        A_CAP_CYCLE_LO,
        A_CAP_PC_LO,
        A_CAP_INSTR,
        A_CAP_CLASS,
        A_STICKY,
        A_IRQ_STATUS,
        A_DROPPED_LO
    };
    if (session_ops && rnd() % 6 == 0) begin
      random_session_change();
      return;
    end
    case (rnd() % 9)
      0: write_ok(A_STICKY, rnd() & 32'h1FF);
      1: write_ok(A_IRQ_STATUS, rnd() & 32'(IRQ_ALL));
      2: write_ok(A_CTRL, 32'h1 | (rnd() & 32'hE));
      3: write_ok(A_IRQ_ENABLE, rnd() & 32'(IRQ_ALL));
      4: begin
        axil_write(A_STICKY, rnd(), 4'(rnd()), resp);
        if (resp !== OKAY) $fatal(1, "cycle %0d: STICKY partial write: BRESP %b", mon_cycle, resp);
      end
      5: read_value(12'(A_COUNT0 + 4 * (rnd() % NCLASSES)), data);
      6: read_value(readable[rnd()%8], data);
      7: begin
        read_value(A_CAP_CYCLE_LO, data);
        read_value(A_CAP_CYCLE_HI, data);
        read_value(A_CAP_PC_LO, data);
        read_value(A_CAP_PC_HI, data);
      end
      default: begin
        read_value(A_RETIRED_LO, data);
        read_value(A_RETIRED_HI, data);
      end
    endcase
  endtask

  // Ends the session, writes a random MODE (classes, killed and violation records, packets,
  // freeze with a short post count) and IRQ_ENABLE, and enables again.
  task automatic random_session_change();
    bit [31:0] mode;
    bit [ 1:0] resp;
    write_ok(A_CTRL, 32'h0);
    wait_cycles(rnd_range(0, 6));
    mode = {
      16'(rnd() % 24),
      4'(rnd() % 4),
      1'(rnd() % 2),
      1'(rnd() % 3 == 0),
      1'(rnd()),
      1'(rnd()),
      8'(rnd() | ((rnd() % 2) ? 8'hFF : 8'h00))
    };
    axil_write(A_MODE, mode, (rnd() % 4 == 0) ? 4'(rnd()) : 4'hF, resp);
    // the disable may still be on its way (ENABLE is read in the write cycle)
    if (resp !== OKAY && resp !== SLVERR)
      $fatal(1, "cycle %0d: MODE write: BRESP %b", mon_cycle, resp);
    write_ok(A_IRQ_ENABLE, rnd() & 32'(IRQ_ALL));
    wait_cycles(rnd_range(0, 10));
    write_ok(A_CTRL, 32'h1);
  endtask

  // Waits, up to a limit, for a cycle whose pins carry a taken redirect.
  task automatic wait_taken_redirect(input int limit);
    for (int waited = 0; waited < limit && !tb_core_done(); waited++) begin
      @(negedge clk);
      if (tap_exec_fire === 1'b1 && tap_exec_redirect === 1'b1 && tap_exec_kill === 1'b0) return;
    end
  endtask

  // One arming event for a program run: CTRL.ENABLE written 0 and then 1 (random gap, sometimes
  // none), or a monitor reset of 1 to 3 cycles with the core running; half of them in the cycle
  // after a taken redirect, so that the monitor arms again while the front end refills.
  task automatic random_arm_op();
    bit at_redirect = rnd() % 2 == 0;
    if (arm_resets && rnd() % 3 == 0) begin
      wait_bus_idle();
      if (at_redirect) wait_taken_redirect(2000);
      reset_left = rnd_range(1, 3);
      // the stall starts with the reset, so that no fetch follows it before the first issue
      if (reset_stall_percent > 0 && int'(rnd() % 100) < reset_stall_percent) begin
        core_stall_front_end(reset_left);
        arm_reset_stalls++;
      end
      wait_cycles(reset_left + 1);
      bus_pause = 0;
      arm_resets_done++;
      if (at_redirect) arm_resets_at_redirect++;
      return;
    end
    if (at_redirect && rnd() % 2 == 0) begin
      // the session ends at the redirect and arming is asked for right behind it
      wait_taken_redirect(2000);
      write_ok(A_CTRL, 32'h0);
    end else begin
      write_ok(A_CTRL, 32'h0);
      if (at_redirect) wait_taken_redirect(2000);
      else wait_cycles(rnd_range(0, 8));
    end
    write_ok(A_CTRL, 32'h1);
    arm_toggles++;
    if (at_redirect) arm_toggles_at_redirect++;
  endtask

  // Background STATUS and counter reads while the program runs.
  task automatic poll_while_running(input longint until_core_cycle);
    bit [31:0] data;
    while (!tb_core_done() && (until_core_cycle < 0 || tb_core_cycle() < until_core_cycle)) begin
      if (arm_toggle_gap > 0) begin
        wait_cycles(rnd_range(0, arm_toggle_gap));
        if (!tb_core_done()) random_arm_op();
        if (tb_core_error() != "") $fatal(1, "core model stopped: %s", tb_core_error());
        continue;
      end
      wait_cycles(rnd_range(5, 60));
      if (register_ops) random_register_op();
      else if (poll_enable) begin
        case (rnd() % 4)
          0: read_value(A_STATUS, data);
          1: read_value(A_RETIRED_LO, data);
          2: read_value(A_RECORDS_LO, data);
          default: read_value(A_CYCLE_LO, data);
        endcase
      end
      if (tb_core_error() != "") $fatal(1, "core model stopped: %s", tb_core_error());
    end
  endtask

  // ------------------------------------------------------------------ end of test
  task automatic finish_session();
    stop_background_reader();
    drain_stream();
    if (ref_state != ST_OFF) write_ok(A_CTRL, 32'h0);
    wait_state(ST_OFF, 100, "final disable");
    drain_stream();
    read_all_registers();
  endtask

  function automatic string class_names(input int vec);
    string names[8] = '{
        "RAW",
        "STALE_REG",
        "STALE_MEM",
        "REDIRECT",
        "PCSEQ",
        "ORPHAN",
        "OVERRUN",
        "LOST_WB"
    };
    string text = "";
    for (int b = 0; b < 8; b++) if (vec[b]) text = {text, (text == "") ? "" : "+", names[b]};
    return (text == "") ? "none" : text;
  endfunction

  // Detection against the core model's ground truth: the right class on violation_pulse
  // no later than two cycles after the pin cycle.
  task automatic report_detection(input bit must_pass);
    int    total = tb_fault_count();
    int    detected = 0;
    real   percent;
    string detect_path;
    for (int i = 0; i < total; i++) begin
      int     kind = int'(tb_fault_field(i, 0));
      int     class_bit = int'(tb_fault_field(i, 1));
      longint pin = tb_fault_field(i, 2);
      longint at = pin + core_offset;
      longint seen = -1;
      for (longint m = at; m <= at + 2; m++)
      if (m >= 0 && m < hist_pulse.size() && hist_pulse[m][class_bit]) begin
        seen = m;
        break;
      end
      tb_detect_note(i, at, seen);
      if (seen >= 0) begin
        detected++;
        $display(
            "fault %0d: %s at core pin cycle %0d = monitor cycle %0d (class %s): detected at cycle %0d",
            i, tb_fault_name(kind), pin, at, class_names(1 << class_bit), seen);
      end else begin
        string  reason;
        longint capture = at + 1;
        if (capture < 0 || capture >= hist_ref_flags.size()) reason = "outside the recorded run";
        else if (!hist_ref_flags[capture][0])
          reason = "monitor not checking-active in the capture cycle";
        else if (hist_ref_raw[capture][class_bit]) reason = "class masked by MODE.CLASS_EN";
        else if (hist_ref_flags[capture][1])
          reason = $sformatf(
              "untracked mode: the check is paused (raised %s)", class_names(hist_ref_raw[capture])
          );
        else if (hist_ref_flags[capture][3] && class_bit == 0)
          reason = "RAW paused after an overrun";
        else
          reason = $sformatf(
              "the pins are no %s violation by the specification (raised %s)",
              class_names(
                  1 << class_bit
              ),
              class_names(
                  hist_ref_raw[capture]
              )
          );
        $display("MISS fault %0d: %s at pin cycle %0d (class %s): %s; pulses %02h %02h %02h", i,
                 tb_fault_name(kind), pin, class_names(1 << class_bit), reason,
                 (at >= 0) ? hist_pulse[at] : 8'h0, hist_pulse[at+1], hist_pulse[at+2]);
      end
    end
    percent = (total == 0) ? 0.0 : 100.0 * real'(detected) / real'(total);
    $display("detection rate: %0d/%0d (%0.1f%%)", detected, total, percent);
    // the per-run detection file, one line per fault, for the table over all runs
    if ($value$plusargs("fault_table=%s", detect_path) && tb_detect_write(detect_path) != 0)
      $fatal(1, "cannot write the detection file '%s'", detect_path);
    if (must_pass) begin
      if (total == 0) $fatal(1, "no injected fault fired: the detection rate cannot be measured");
      if (detected * 100 < 98 * total)
        $fatal(1, "detection rate %0.1f%% is below the 98%% target", percent);
    end
  endtask

  task automatic report_figures();
    $display("figures: cycles %0d, core cycles %0d, core retired %0d", mon_cycle, tb_core_cycle(),
             tb_core_retired());
    $display(
        "figures: records %0d (start %0d retire %0d killed %0d violation %0d extension %0d marker %0d end %0d)",
        beats, rec_count[REC_START], rec_count[REC_RETIRE], rec_count[REC_KILLED],
        rec_count[REC_VIOLATION], rec_count[REC_EXTENSION], rec_count[REC_MARKER],
        rec_count[REC_END]);
    $display(
        "figures: drops %0d (markers %0d), longest run of beats %0d, max FIFO level %0d of %0d",
        marker_count_sum, rec_count[REC_MARKER], longest_beat_run, ref_max_level, FIFO_DEPTH + 1);
    $display("figures: violation cycles %0d, bus accesses %0d", ref_violation_cycles, bus_ops_done);
    $display(
        "figures: trig_in pulses %0d (cross-triggers %0d), trigger pulses %0d, bad ts_value steps %0d (%0d in a CLEAR_TS_STEP cycle)",
        trig_pulses, cross_triggers, dut_triggers, ts_glitches, ts_clears_kept);
    if (arm_toggle_gap > 0)
      $display(
          "figures: enable toggles %0d (%0d at a redirect), monitor resets %0d (%0d at a redirect, %0d with a front-end stall)",
          arm_toggles,
          arm_toggles_at_redirect,
          arm_resets_done,
          arm_resets_at_redirect,
          arm_reset_stalls
      );
  endtask

  // Every record of the run against the core model: one RETIRE per retired instruction,
  // counting the retires the reference dropped (each is in a marker count).
  task automatic check_retire_count();
    longint expected = tb_core_retired();
    if (retire_records + ref_dropped_retires != expected)
      $fatal(
          1,
          "RETIRE records %0d + dropped retires %0d expected core_retired() = %0d",
          retire_records,
          ref_dropped_retires,
          expected
      );
  endtask

  task automatic check_clean();
    bit [31:0] sticky;
    if (ref_violation_cycles != 0)
      $fatal(1, "a fault-free run raised violations in %0d cycles", ref_violation_cycles);
    read_value(A_STICKY, sticky);
    if (sticky !== 0) $fatal(1, "a fault-free run left STICKY = %08h", sticky);
  endtask

  // ------------------------------------------------------------------ tests
  task automatic start_core_with_reset();
    pin_source = SRC_CORE;
    reset_left = 4;
    wait_cycles(6);
  endtask

  task automatic test_program();
    string inject_plan = "";
    string detect_path = "";
    // an injection plan: fault sites over the whole run, armed before the core's first cycle;
    // the plan removes an old detection file, so that only this run's can be found
    if ($value$plusargs("inject=%s", inject_plan)) begin
      void'($value$plusargs("fault_table=%s", detect_path));
      if (tb_inject_plan(inject_plan, int'(mode_value), detect_path) != 0)
        $fatal(1, "bad +inject plan '%s'", inject_plan);
    end
    if (has_mode) begin
      pin_source = SRC_IDLE;
      reset_left = 4;
      wait_cycles(6);
      configure_mode();
      pin_source = SRC_CORE;
    end else begin
      start_core_with_reset();
    end
    if (fault_spec != "" && tb_arm_faults(fault_spec) <= 0)
      $fatal(1, "bad +faults specification '%s'", fault_spec);
    start_background_reader();
    if (random_fault_count > 0) tb_random_faults(random_fault_count, 50);
    poll_while_running(-1);
    wait_core_done();
    wait_cycles(int'(tail_cycles));
    // the halted core is idle: no armed fault may fire once the session is being closed
    pin_source = SRC_IDLE;
    finish_session();
    report_figures();
    if (expect_clean) begin
      check_clean();
      check_retire_count();
      if (tb_fault_count() != 0)
        $fatal(1, "a fault-free run has %0d ground-truth faults", tb_fault_count());
    end
    // bursts of FIFO_DEPTH low cycles, each begun with the FIFO empty, lose nothing
    if (tready_mode == TR_BURST && marker_count_sum != 0)
      $fatal(1, "tready bursts of FIFO_DEPTH cycles dropped %0d records", marker_count_sum);
    if (fault_spec != "" || random_fault_count > 0 || inject_plan != "")
      report_detection(expect_detect);
    if (sessions == 0) $fatal(1, "no START record on the stream");
  endtask

  // Bus bad input: unmapped read and write, MODE while enabled, read-only registers.
  task automatic test_bus_bad();
    bit [31:0] data;
    bit [1:0] resp;
    bit [11:0] unmapped[10] = '{
        12'h00C,
        12'h01C,
        12'h028,
        12'h02C,
        12'h048,
        12'h054,
        12'h058,
        12'h0A0,
        12'h400,
        12'hFFC
    };
    bit [11:0] read_only[15] = '{
        A_ID,
        A_VERSION,
        A_PARAM,
        A_STATUS,
        A_CAP_CYCLE_LO,
        A_CAP_PC_LO,
        A_CAP_INSTR,
        A_CAP_CLASS,
        A_COUNT0,
        12'h078,
        A_COUNT7,
        A_CYCLE_LO,
        A_RETIRED_LO,
        A_DROPPED_HI,
        A_RECORDS_LO
    };
    start_core_with_reset();
    wait_cycles(20);
    foreach (unmapped[k]) begin
      axil_read(unmapped[k], data, resp);
      if (resp !== SLVERR || data !== 0)
        $fatal(
            1, "unmapped read 0x%03h: expected SLVERR and 0 got %b %08h", unmapped[k], resp, data
        );
      axil_write(unmapped[k], 32'hFFFF_FFFF, 4'hF, resp);
      if (resp !== SLVERR)
        $fatal(1, "unmapped write 0x%03h: expected SLVERR got %b", unmapped[k], resp);
    end
    // MODE while enabled: SLVERR and MODE unchanged
    axil_write(A_MODE, 32'h0000_0000, 4'hF, resp);
    if (resp !== SLVERR) $fatal(1, "MODE write while enabled: expected SLVERR got %b", resp);
    read_value(A_MODE, data);
    if (data !== MODE_RESET)
      $fatal(1, "MODE after a refused write: expected %08h got %08h", MODE_RESET, data);
    // read-only registers: SLVERR, no side effect
    foreach (read_only[k]) begin
      axil_write(read_only[k], 32'hA5A5_5A5A, 4'hF, resp);
      if (resp !== SLVERR)
        $fatal(1, "write to read-only 0x%03h: expected SLVERR got %b", read_only[k], resp);
    end
    read_value(A_ID, data);
    if (data !== 32'h41505254) $fatal(1, "ID changed by a refused write: %08h", data);
    // a write with no strobe is performed and changes nothing
    axil_write(A_IRQ_ENABLE, 32'(IRQ_ALL), 4'h0, resp);
    if (resp !== OKAY) $fatal(1, "IRQ_ENABLE write without strobes: expected OKAY got %b", resp);
    read_value(A_IRQ_ENABLE, data);
    if (data !== 0) $fatal(1, "IRQ_ENABLE changed by a write without strobes: %08h", data);
    // the refused accesses left the session running
    read_value(A_STATUS, data);
    if (data[1:0] !== 2'(ST_ARMED))
      $fatal(1, "STATUS.STATE after bad accesses: expected ARMED got %0d", data[1:0]);
    poll_while_running(-1);
    wait_core_done();
    wait_cycles(int'(tail_cycles));
    finish_session();
    report_figures();
    if (expect_clean) begin
      check_clean();
      check_retire_count();
    end
  endtask

  // Disable and enable mid-program: END (disable), re-arming at the next pipe_empty, new START.
  task automatic test_disable_enable();
    bit [31:0] mode_next = 32'h0000_23FF;  // TRACE_KILLED and 4-record packets in the new session
    start_core_with_reset();
    poll_while_running(action_cycle);
    if (tb_core_done()) $fatal(1, "the program ended before the disable point");
    write_ok(A_CTRL, 32'h0);
    wait_state(ST_OFF, 50, "disable");
    wait_cycles(rnd_range(3, 20));
    write_ok(A_MODE, mode_next);
    write_ok(A_CTRL, 32'h1);
    while (ref_state == ST_OFF) @(negedge clk);
    poll_while_running(-1);
    wait_core_done();
    wait_cycles(int'(tail_cycles));
    finish_session();
    report_figures();
    if (sessions < 2)
      $fatal(1, "expected a second session after re-enabling, got %0d START records", sessions);
    if (rec_count[REC_END] != sessions)
      $fatal(1, "END records %0d expected %0d", rec_count[REC_END], sessions);
    if (first_end_reason != 1)
      $fatal(1, "first END reason expected 1 (disable) got %0d", first_end_reason);
    if (expect_clean) check_clean();
  endtask

  // Monitor reset mid-program: the monitor re-arms at the next pipe_empty with a new START.
  task automatic test_reset_mid();
    start_core_with_reset();
    poll_while_running(action_cycle);
    if (tb_core_done()) $fatal(1, "the program ended before the reset point");
    wait_bus_idle();
    reset_left = 3;
    wait_cycles(5);
    bus_pause = 0;
    poll_while_running(-1);
    wait_core_done();
    wait_cycles(int'(tail_cycles));
    finish_session();
    report_figures();
    if (sessions < 2)
      $fatal(1, "expected a START after the monitor reset, got %0d START records", sessions);
    if (start_cycles[start_cycles.size()-1] > 1000)
      $fatal(
          1,
          "START after the reset at event cycle %0d: the cycle counter did not restart",
          start_cycles[start_cycles.size()-1]
      );
    if (expect_clean) check_clean();
  endtask

  // Post-trigger freeze: one fault, FROZEN, END (freeze), IRQ FROZEN; with +frozen_faults more
  // faults armed once FROZEN, each pulsed, made sticky and counted while the capture keeps the
  // first and no record follows the END; then disable and re-arm.
  task automatic test_freeze();
    bit [31:0] data, first_class;
    string frozen_spec;
    int armed_before, frozen_count;
    pin_source = SRC_IDLE;
    reset_left = 4;
    wait_cycles(6);
    configure_mode();
    pin_source = SRC_CORE;
    if (tb_arm_faults(fault_spec) <= 0) $fatal(1, "the freeze test needs +faults");
    wait_state(ST_FROZEN, 200000, "freeze after the trigger");
    // faults for FROZEN are armed at once, while the program still runs
    armed_before = tb_fault_count();
    frozen_count = 0;
    if ($value$plusargs("frozen_faults=%s", frozen_spec)) begin
      frozen_count = tb_arm_faults(frozen_spec);
      if (frozen_count <= 0) $fatal(1, "bad +frozen_faults specification '%s'", frozen_spec);
    end
    wait_cycles(10);
    read_value(A_STATUS, data);
    if (data[1:0] !== 2'(ST_FROZEN)) $fatal(1, "STATUS.STATE expected FROZEN got %0d", data[1:0]);
    read_value(A_IRQ_STATUS, data);
    if (data[2:0] !== 3'b101)
      $fatal(1, "IRQ_STATUS expected VIOLATION and FROZEN (101) got %03b", data[2:0]);
    if (irq !== 1'b1) $fatal(1, "irq expected high while VIOLATION and FROZEN are enabled");
    read_value(A_CAP_CLASS, first_class);
    if (frozen_count > 0) begin
      // the checker keeps running in FROZEN
      bit [31:0] records_before;
      read_value(A_RECORDS_LO, records_before);
      for (int waited = 0; tb_fault_count() < armed_before + frozen_count; waited++) begin
        if (waited > 20000 || tb_core_done())
          $fatal(1, "cycle %0d: the faults armed in FROZEN did not fire", mon_cycle);
        @(negedge clk);
      end
      wait_cycles(6);
      if (ref_state != ST_FROZEN) $fatal(1, "cycle %0d: FROZEN left by a fault", mon_cycle);
      for (int i = armed_before; i < tb_fault_count(); i++) begin
        int class_bit = int'(tb_fault_field(i, 1));
        if (!mode_value[class_bit])
          $fatal(1, "+frozen_faults: class %0d is masked by the test's MODE", class_bit);
        read_value(A_STICKY, data);
        if (!data[class_bit])
          $fatal(
              1,
              "STICKY %08h lacks class %0d of fault %0d (%s, core pin cycle %0d, pc %0h, situation %0h, monitor cycle %0d) fired in FROZEN",
              data,
              class_bit,
              i,
              tb_fault_name(
                  int'(tb_fault_field(i, 0))
              ),
              tb_fault_field(
                  i, 2
              ),
              tb_fault_field(
                  i, 3
              ),
              tb_fault_field(
                  i, 4
              ),
              tb_fault_field(
                  i, 2
              ) + core_offset
          );
        read_value(12'(A_COUNT0 + 4 * class_bit), data);
        if (data == 0) $fatal(1, "CLASS_COUNT%0d is 0 after a fault fired in FROZEN", class_bit);
      end
      read_value(A_CAP_CLASS, data);
      if (data !== first_class)
        $fatal(1, "CAP_CLASS %08h in FROZEN, expected the first capture %08h", data, first_class);
      read_value(A_RECORDS_LO, data);
      if (data != records_before)
        $fatal(1, "%0d records written after the freeze END", data - records_before);
      $display("%0d faults fired in FROZEN, each pulsed, sticky and counted", frozen_count);
    end
    write_ok(A_IRQ_STATUS, 32'(IRQ_ALL));
    wait_cycles(3);
    write_ok(A_CTRL, 32'h2);  // leave FROZEN; clear the capture on the way
    // the cleared capture reads as after reset (each read is also compared with the reference)
    read_value(A_CAP_CLASS, data);
    if (data !== 0) $fatal(1, "CAP_CLASS after CLEAR_CAPTURE expected 0 got %08h", data);
    read_value(A_CAP_PC_LO, data);
    read_value(A_CAP_INSTR, data);
    read_value(A_CAP_CYCLE_LO, data);
    read_value(A_STATUS, data);
    if (data[5] !== 1'b0) $fatal(1, "STATUS.CAPTURE_VALID after CLEAR_CAPTURE expected 0");
    wait_state(ST_OFF, 50, "disable from FROZEN");
    write_ok(A_CTRL, 32'h1);
    wait_core_done();
    wait_cycles(int'(tail_cycles));
    finish_session();
    report_figures();
    // session 0 ends by the MODE set-up, session 1 by the freeze, session 2 by the final disable
    if (end_reasons.size() != 3 || end_reasons[1] != 2 || end_reasons[2] != 1)
      $fatal(1, "END reasons expected 1 2 1 got %p", end_reasons);
    report_detection(1);
  endtask

  // Disable while waiting for pipe_empty, with pipe_empty captured in the first cycle ENABLE
  // reads 0: arming needs CTRL.ENABLE = 1, so no session starts there; the monitor goes OFF.
  task automatic test_disable_at_arming();
    hold_pipe_busy = 1;
    pin_source = SRC_IDLE;
    reset_left = 4;
    wait_cycles(16);
    if (ref_state != ST_WAIT)
      $fatal(1, "cycle %0d: expected WAIT_EMPTY with pipe_empty held low", mon_cycle);
    if (sessions != 0) $fatal(1, "cycle %0d: a session started without pipe_empty", mon_cycle);
    empty_on_ctrl_write = 1;
    write_ok(A_CTRL, 32'h0);
    wait_cycles(12);
    empty_on_ctrl_write = 0;
    if (sessions != 0 || rec_count[REC_END] != 0)
      $fatal(
          1,
          "a disable in WAIT_EMPTY started a session: %0d START and %0d END",
          sessions,
          rec_count[REC_END]
      );
    if (ref_state != ST_OFF) $fatal(1, "cycle %0d: expected OFF after the disable", mon_cycle);
    hold_pipe_busy = 0;
    write_ok(A_CTRL, 32'h1);
    wait_state(ST_ARMED, 50, "arming after the re-enable");
    wait_cycles(20);
    finish_session();
    report_figures();
    if (sessions != 1 || rec_count[REC_END] != 1)
      $fatal(
          1,
          "expected one session with its END, got %0d START and %0d END",
          sessions,
          rec_count[REC_END]
      );
  endtask

  // The shared timebase (EXT_TIMEBASE = 1): a program with ts_value from an offset start, the
  // capture at the shared time of the offending pins, and, with +ts_step_at, one bad step:
  // TS_STEP set and kept until CLEAR_TS_STEP.
  task automatic test_timebase();
    bit [31:0] data, cap_lo, cap_hi;
    bit [63:0] cap_cycle;
    if (EXT_TIMEBASE == 0) $fatal(1, "the timebase test needs EXT_TIMEBASE = 1");
    start_core_with_reset();
    if (fault_spec != "" && tb_arm_faults(fault_spec) <= 0)
      $fatal(1, "bad +faults specification '%s'", fault_spec);
    if (ts_step_at > 0) begin
      while (mon_cycle < ts_step_at - 30) @(negedge clk);
      read_value(A_STATUS, data);
      if (data[STATUS_TS_STEP] !== 1'b0)
        $fatal(1, "cycle %0d: STATUS.TS_STEP set before the bad step", mon_cycle);
      while (mon_cycle < ts_step_at + 4) @(negedge clk);
      read_value(A_STATUS, data);
      if (data[STATUS_TS_STEP] !== 1'b1)
        $fatal(
            1,
            "cycle %0d: STATUS.TS_STEP not set by the bad step of cycle %0d",
            mon_cycle,
            ts_step_at
        );
      wait_cycles(20);
      read_value(A_STATUS, data);
      if (data[STATUS_TS_STEP] !== 1'b1)
        $fatal(1, "cycle %0d: STATUS.TS_STEP not sticky", mon_cycle);
      write_ok(A_CTRL, 32'h1 | CTRL_CLEAR_TS_STEP);
      read_value(A_STATUS, data);
      if (data[STATUS_TS_STEP] !== 1'b0)
        $fatal(1, "cycle %0d: STATUS.TS_STEP not cleared by CLEAR_TS_STEP", mon_cycle);
      read_value(A_CTRL, data);
      if (data !== 32'h1) $fatal(1, "CTRL reads %08h after a W1P write, expected 00000001", data);
    end
    if (ts_clear_race) begin
      // a step error in the cycle of the clear keeps TS_STEP set
      longint kept_before = ts_clears_kept;
      int tries = 0;
      bus_pipelined = 1;
      ts_glitch_on_clear = 1;
      while (ts_clears_kept == kept_before && tries < 60) begin
        fork
          write_ok(A_IRQ_ENABLE, 32'h0);
          begin
            @(negedge clk);
            write_ok(A_CTRL, 32'h1 | CTRL_CLEAR_TS_STEP);
          end
        join
        tries++;
      end
      ts_glitch_on_clear = 0;
      if (ts_clears_kept == kept_before)
        $fatal(1, "no bad step met a CLEAR_TS_STEP cycle in %0d tries", tries);
      read_value(A_STATUS, data);
      if (data[STATUS_TS_STEP] !== 1'b1)
        $fatal(
            1, "cycle %0d: STATUS.TS_STEP cleared although a step error met the clear", mon_cycle
        );
      write_ok(A_CTRL, 32'h1 | CTRL_CLEAR_TS_STEP);
      read_value(A_STATUS, data);
      if (data[STATUS_TS_STEP] !== 1'b0)
        $fatal(1, "cycle %0d: STATUS.TS_STEP not cleared by a clean CLEAR_TS_STEP", mon_cycle);
      $display("a bad step in a CLEAR_TS_STEP cycle kept TS_STEP (after %0d tries)", tries);
    end
    poll_while_running(-1);
    wait_core_done();
    wait_cycles(int'(tail_cycles));
    pin_source = SRC_IDLE;
    finish_session();
    report_figures();
    read_value(A_STATUS, data);
    if (data[STATUS_TS_STEP] !== 1'b0)
      $fatal(1, "STATUS.TS_STEP set at the end of the run (bad steps after the clear: none)");
    // the capture's cycle is the shared time at which the core drove the offending pins
    if (tb_fault_count() > 0) begin
      longint pin_mon = tb_fault_field(0, 2) + core_offset;
      read_value(A_CAP_CYCLE_LO, cap_lo);
      read_value(A_CAP_CYCLE_HI, cap_hi);
      cap_cycle = {cap_hi, cap_lo};
      if (pin_mon < 0 || pin_mon >= hist_ts.size() || cap_cycle !== hist_ts[pin_mon])
        $fatal(
            1,
            "CAP_CYCLE %h expected ts_value %h driven with the first fault's pins (monitor cycle %0d)",
            cap_cycle,
            (pin_mon >= 0 && pin_mon < hist_ts.size()) ? hist_ts[pin_mon] : 64'h0,
            pin_mon
        );
      $display("CAP_CYCLE %h = ts_value of the first fault's pins (monitor cycle %0d)", cap_cycle,
               pin_mon);
      report_detection(expect_detect);
    end
    if (expect_clean) begin
      check_clean();
      check_retire_count();
    end
    if (sessions == 0) $fatal(1, "no START record on the stream");
    $display("START absolute cycles (shared axis) checked for %0d sessions", sessions);
  endtask

  // A directed tap script with its hand-derived pulses, register checkpoints and figures. A
  // script that names a MODE runs in a session configured with it before its first pin.
  task automatic test_script();
    int expect_count = tb_script_expect_count();
    int checkpoint_count = tb_script_checkpoint_count();
    int next_checkpoint = 0;
    longint fig;
    longint script_mode = tb_script_figure("mode");
    longint script_irq_enable = tb_script_figure("irq_enable");
    if (script_mode >= 0) begin
      pin_source = SRC_IDLE;
      reset_left = 4;
      wait_cycles(6);
      mode_value = 32'(script_mode);
      irq_enable_value = (script_irq_enable >= 0) ? 32'(script_irq_enable) : 32'h0;
      if (tb_script_figure("start_waiting") > 0) begin
        // the new session waits for pipe_empty: idle pins hold it low until the script runs
        write_ok(A_CTRL, 32'h0);
        wait_state(ST_OFF, 50, "disable for MODE");
        write_ok(A_MODE, mode_value);
        write_ok(A_IRQ_ENABLE, irq_enable_value);
        hold_pipe_busy = 1;
        write_ok(A_CTRL, 32'h1);
        wait_state(ST_WAIT, 50, "enable into WAIT_EMPTY");
        wait_cycles(2);
      end else begin
        configure_mode();
      end
      tready_mode = TR_SCRIPT;
      pin_source  = SRC_SCRIPT;
      wait_cycles(1);
      hold_pipe_busy = 0;
    end else begin
      tready_mode = TR_SCRIPT;
      pin_source  = SRC_SCRIPT;
      reset_left  = 4;
      wait_cycles(6);
    end
    start_background_reader();
    while (tb_script_index() < tb_script_len()) begin
      if (next_checkpoint < checkpoint_count) begin
        int addr, mask, value;
        int pin = tb_script_checkpoint_reg(next_checkpoint, addr, mask, value);
        int kind = tb_script_checkpoint_kind(next_checkpoint);
        if (tb_script_index() >= pin) begin
          bit [31:0] data;
          if (kind == CHECK_WRITE) begin
            write_ok(12'(addr), 32'(value));
          end else if (kind == CHECK_RESET) begin
            // a monitor reset in operation, with both bus channels idle
            wait_bus_idle();
            reset_left = value;
            wait_cycles(value + 1);
            bus_pause = 0;
          end else begin
            read_value(12'(addr), data);
            if ((data & 32'(mask)) !== (32'(value) & 32'(mask)))
              $fatal(
                  1,
                  "cycle %0d: checkpoint %0d: register 0x%03h expected %08h under mask %08h got %08h",
                  mon_cycle,
                  next_checkpoint,
                  addr,
                  value & mask,
                  mask,
                  data & mask
              );
          end
          next_checkpoint++;
          continue;
        end
      end
      if (register_ops) begin
        wait_cycles(rnd_range(2, 40));
        random_register_op();
        if (reset_ops && rnd() % 10 == 0) begin
          // a monitor reset in operation, with both bus channels idle
          wait_bus_idle();
          reset_left = rnd_range(1, 3);
          wait_cycles(reset_left + 1);
          bus_pause = 0;
        end
      end else begin
        @(negedge clk);
      end
    end
    wait_cycles(10);
    finish_session();
    report_figures();
    // pulses by hand: exactly the listed ones, nothing elsewhere (the fuzz lists none). The
    // pulse of a pin cycle shows two cycles later; cycles are counted over the whole run, so that
    // a monitor reset inside the script (its cycles not compared, the pins paused) keeps the map.
    if (script_name != "fuzz") begin
      longint first = -1, last = -1;
      foreach (hist_script_pin[t]) begin
        if (hist_script_pin[t] == 0 && first < 0) first = t;
        if (hist_script_pin[t] == tb_script_len() - 1) last = t;
      end
      for (longint t = first; first >= 0 && t <= last + 2 && t < hist_run_pulse.size(); t++) begin
        int expected = 0;
        int pin_driven = (t >= 2) ? hist_script_pin[t-2] : -1;
        if (!hist_run_compared[t]) continue;
        for (int i = 0; i < expect_count; i++) begin
          int pin;
          int classes = tb_script_expect(i, pin);
          if (pin_driven >= 0 && pin == pin_driven) expected = classes;
        end
        if (hist_run_pulse[t] != 8'(expected))
          $fatal(
              1,
              "run cycle %0d (script pin %0d + 2): script pulse expected %02h (%s) got %02h",
              t,
              pin_driven,
              expected,
              class_names(
                  expected
              ),
              hist_run_pulse[t]
          );
      end
      if (first < 0 || last < 0) $fatal(1, "the script's pins were not all driven");
    end
    fig = tb_script_figure("triggers");
    if (fig >= 0 && dut_triggers != fig)
      $fatal(1, "trigger pulses expected %0d got %0d", fig, dut_triggers);
    fig = tb_script_figure("sessions");
    if (fig >= 0 && sessions != fig) $fatal(1, "START records expected %0d got %0d", fig, sessions);
    fig = tb_script_figure("freeze_end");
    if (fig >= 0) begin
      longint seen = -1;
      foreach (end_reasons[k]) begin
        if (end_reasons[k] == 2 && seen < 0) seen = end_cycles[k] - script_base;
      end
      if (seen != fig)
        $fatal(1, "END (freeze) expected at script event cycle %0d got %0d (-1: none)", fig, seen);
    end
    if (next_checkpoint != checkpoint_count) $fatal(1, "script checkpoints not all read");
    fig = tb_script_figure("dropped");
    if (fig >= 0 && marker_count_sum != fig)
      $fatal(1, "dropped records expected %0d got %0d", fig, marker_count_sum);
    fig = tb_script_figure("markers");
    if (fig >= 0 && rec_count[REC_MARKER] != fig)
      $fatal(1, "MARKER records expected %0d got %0d", fig, rec_count[REC_MARKER]);
    fig = tb_script_figure("marker_count");
    if (fig >= 0 && first_marker_count != fig)
      $fatal(1, "marker count expected %0d got %0d", fig, first_marker_count);
    fig = tb_script_figure("marker_elapsed");
    if (fig >= 0 && first_marker_elapsed != fig)
      $fatal(1, "marker elapsed expected %0d got %0d", fig, first_marker_elapsed);
    fig = tb_script_figure("extensions");
    if (fig >= 0 && rec_count[REC_EXTENSION] != fig)
      $fatal(1, "EXTENSION records expected %0d got %0d", fig, rec_count[REC_EXTENSION]);
    fig = tb_script_figure("retire_records");
    if (fig >= 0 && retire_records != fig)
      $fatal(1, "RETIRE records expected %0d got %0d", fig, retire_records);
    fig = tb_script_figure("min_sustained");
    if (fig >= 0 && longest_beat_run < fig)
      $fatal(1, "sustained beats expected at least %0d got %0d", fig, longest_beat_run);
    fig = tb_script_figure("max_level");
    if (fig >= 0 && ref_max_level != fig)
      $fatal(1, "max FIFO level expected %0d got %0d", fig, ref_max_level);
    fig = tb_script_figure("last_retire_delta");
    if (fig >= 0 && last_retire_delta != fig)
      $fatal(1, "last RETIRE delta expected %0d got %0d", fig, last_retire_delta);
  endtask

  // ------------------------------------------------------------------ main
  initial begin
    int rc;
    // every testbench variable starts known, whatever the random initial state
    rst_n = 0;
    s_axil_awvalid = 0;
    s_axil_wvalid = 0;
    s_axil_arvalid = 0;
    s_axil_bready = 0;
    s_axil_rready = 0;
    s_axil_awaddr = 0;
    s_axil_wdata = 0;
    s_axil_wstrb = 0;
    s_axil_araddr = 0;
    s_axil_awprot = 0;
    s_axil_arprot = 0;
    m_axis_tready = 1;
    tap_fetch_valid = 0;
    tap_fetch_pc = 0;
    tap_fetch_epoch = 0;
    tap_decode_fire = 0;
    tap_decode_pc = 0;
    tap_decode_instr = 0;
    tap_decode_epoch = 0;
    tap_exec_fire = 0;
    tap_exec_kill = 0;
    tap_exec_redirect = 0;
    tap_exec_target = 0;
    tap_wb_en = 0;
    tap_wb_rd = 0;
    tap_wb_data = 0;
    tap_dmem_valid = 0;
    tap_dmem_write = 0;
    tap_pipe_empty = 0;
    ts_value = 0;
    trig_in = 0;
    ts_glitch_last = -1;
    ts_glitches = 0;
    trig_pulses = 0;
    dut_triggers = 0;
    cross_triggers = 0;
    ts_clears_kept = 0;
    script_base = 0;
    session_start_mon = 0;
    session_start_ts = 0;
    hold_pipe_busy = 0;
    empty_on_ctrl_write = 0;
    ctrl_write_next = 0;
    last_ctrl_write_cycle = -1;
    mon_cycle = 0;
    total_cycles = 0;
    first_after_reset = 1;
    reset_left = 1 << 30;
    pin_source = SRC_IDLE;
    core_started = 0;
    core_offset = 0;
    core_offset_valid = 0;
    drain_mode = 0;
    tready_phase_left = 0;
    tready_phase_low = 0;
    ref_state = 0;
    ref_fifo_level = 0;
    ref_max_level = 0;
    ref_out_valid = 0;
    ref_drops_waiting = 0;
    ref_end_waiting = 0;
    ref_dropped_retires = 0;
    ref_violation_cycles = 0;
    bus_next_id = 0;
    write_presenting = 0;
    read_presenting = 0;
    bus_pause = 0;
    reader_run = 0;
    aw_held = 0;
    w_held = 0;
    b_waiting = 0;
    r_waiting = 0;
    bus_ops_done = 0;
    aw_sent = 0;
    w_sent = 0;
    ar_sent = 0;
    aw_delay = 0;
    w_delay = 0;
    ar_delay = 0;
    held_addr = 0;
    held_data = 0;
    held_strb = 0;
    expected_bresp = 0;
    expected_rresp = 0;
    expected_rdata = 0;
    beats = 0;
    stream_event_cycle = 0;
    stream_in_session = 0;
    sessions = 0;
    foreach (rec_count[k]) rec_count[k] = 0;
    retire_records = 0;
    marker_count_sum = 0;
    first_marker_count = -1;
    first_marker_elapsed = -1;
    last_retire_delta = -1;
    first_end_reason = -1;
    beat_run = 0;
    longest_beat_run = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "program";
    if (!$value$plusargs("elf=%s", elf_path)) elf_path = "";
    if (!$value$plusargs("script=%s", script_name)) script_name = "";
    if (!$value$plusargs("faults=%s", fault_spec)) fault_spec = "";
    if (!$value$plusargs("tready=%s", tready_name)) tready_name = "high";
    if (!$value$plusargs("stages=%d", core_stages)) core_stages = 3;
    if (!$value$plusargs("mem_lat=%d", mem_latency)) mem_latency = 3;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("random_faults=%d", random_fault_count)) random_fault_count = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    if (!$value$plusargs("mode=%h", mode_value)) begin
      mode_value = MODE_RESET;
      has_mode   = 0;
    end else begin
      has_mode = 1;
    end
    if (!$value$plusargs("irq_enable=%h", irq_enable_value)) irq_enable_value = 0;
    if (!$value$plusargs("action_cycle=%d", action_cycle)) action_cycle = 300;
    if (!$value$plusargs("tail=%d", tail_cycles)) tail_cycles = 20;
    // the default shared start puts CYCLE_LO's carry into CYCLE_HI early in the run
    if (!$value$plusargs("ts_base=%h", ts_base)) ts_base = 64'h0000_0000_FFFF_FC00;
    if (!$value$plusargs("ts_step_at=%d", ts_step_at)) ts_step_at = -1;
    if (!$value$plusargs("ts_step=%h", ts_step)) ts_step = 64'd7;
    if (!$value$plusargs("ts_glitch_rate=%d", ts_glitch_rate)) ts_glitch_rate = 0;
    ts_clear_race = $test$plusargs("ts_clear_race");
    ts_glitch_on_clear = 0;
    bready_next = 0;
    if (!$value$plusargs("trig_rate=%d", trig_rate)) trig_rate = 0;
    ts_now = ts_base;
    expect_clean = $test$plusargs("clean");
    expect_detect = $test$plusargs("detect");
    poll_enable = !$test$plusargs("no_poll");
    register_ops = $test$plusargs("register_ops");
    bus_pipelined = $test$plusargs("bus_pipelined");
    session_ops = $test$plusargs("session_ops");
    reset_ops = $test$plusargs("reset_ops");
    if (!$value$plusargs("fuzz_cycles=%d", fuzz_cycles)) fuzz_cycles = 0;
    if (!$value$plusargs("arm_toggles=%d", arm_toggle_gap)) arm_toggle_gap = 0;
    arm_resets = $test$plusargs("arm_resets");
    if (!$value$plusargs("reset_stall=%d", reset_stall_percent) || elf_path == "")
      reset_stall_percent = 0;
    arm_reset_stalls = 0;
    arm_toggles = 0;
    arm_toggles_at_redirect = 0;
    arm_resets_done = 0;
    arm_resets_at_redirect = 0;
    tb_script_request_length(fuzz_cycles);
    rng_state = 32'(seed) * 32'h9E3779B1 + 32'h7F4A7C15;
    if (rng_state == 0) rng_state = 1;
    case (tready_name)
      "high":   tready_mode = TR_HIGH;
      "random": tready_mode = TR_RANDOM;
      "burst":  tready_mode = TR_BURST;
      "long":   tready_mode = TR_LONG;
      default:  $fatal(1, "unknown +tready=%s", tready_name);
    endcase
    hist_pulse = new[max_cycles + 8];
    hist_ref_raw = new[max_cycles + 8];
    hist_ref_flags = new[max_cycles + 8];
    hist_pins = new[max_cycles + 8];
    hist_ts = new[max_cycles + 8];
    hist_script_pin = new[max_cycles + 8];
    foreach (hist_script_pin[k]) hist_script_pin[k] = -1;
    hist_run_pulse = new[max_cycles + 8];
    hist_run_compared = new[max_cycles + 8];

    rc = tb_setup(
        elf_path,
        (test_name == "script") ? script_name : "",
        XLEN,
        NREGS,
        SB_SIZE,
        EPOCH_W,
        BYPASS,
        REDIRECT_LAT,
        TDATA_WIDTH,
        FIFO_DEPTH,
        EXT_TIMEBASE,
        SB_SPARE,
        core_stages,
        mem_latency,
        seed
    );
    if (rc != 0) $fatal(1, "setup failed: %s", tb_setup_error());
    if ($value$plusargs("passes=%d", program_passes) && elf_path != "")
      core_set_passes(program_passes);
    if ($value$plusargs("hold_stale=%d", hold_stale_percent) && elf_path != "") begin
      core_set_hold_stale(hold_stale_percent);
      $display("core: decode holds old-epoch instructions in %0d%% of the redirect-pending cycles",
               hold_stale_percent);
    end
    if (reset_stall_percent > 0)
      $display(
          "core: the front end stalls around %0d%% of the monitor resets", reset_stall_percent
      );
    $display(
        "test %s: elf '%s' script '%s' stages %0d mem_lat %0d seed %0d tready %s faults '%s' random %0d",
        test_name, elf_path, script_name, core_stages, mem_latency, seed, tready_name, fault_spec,
        random_fault_count);
    $display(
        "parameters: XLEN %0d NREGS %0d SB_SIZE %0d EPOCH_W %0d BYPASS %0d REDIRECT_LAT %0d TDATA_WIDTH %0d FIFO_DEPTH %0d EXT_TIMEBASE %0d SB_SPARE %0d",
        XLEN, NREGS, SB_SIZE, EPOCH_W, BYPASS, REDIRECT_LAT, TDATA_WIDTH, FIFO_DEPTH, EXT_TIMEBASE,
        SB_SPARE);
    wait_cycles(2);
    reset_left = 0;  // the sequences below set their own reset length
    case (test_name)
      "program": test_program();
      "bus_bad": test_bus_bad();
      "disable_enable": test_disable_enable();
      "reset_mid": test_reset_mid();
      "freeze": test_freeze();
      "disable_at_arming": test_disable_at_arming();
      "script": test_script();
      "timebase": test_timebase();
      default: $fatal(1, "unknown +test=%s", test_name);
    endcase
    $display("TEST PASSED");
    $finish;
  end

endmodule
