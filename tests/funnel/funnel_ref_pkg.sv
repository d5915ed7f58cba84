// Reference model of apron_funnel written from its specification (doc/funnel.rst): the inputs,
// the arbiter and run framer, the output slice, the shared timebase and the registers, one
// cycle at a time. A cycle is evaluate (combinational values), bus accesses, then commit.
package funnel_ref_pkg;

  localparam int MaxSources = 8;
  localparam int RecBits = 256;
  typedef bit [RecBits-1:0] record_t;

  localparam bit [3:0] RecStart = 4'd1;
  localparam bit [3:0] RecEnd = 4'd7;
  localparam bit [3:0] RecSource = 4'd8;
  localparam bit [3:0] RecMalformed = 4'd15;

  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegVersion = 12'h004;
  localparam bit [11:0] RegParam = 12'h008;
  localparam bit [11:0] RegCtrl = 12'h010;
  localparam bit [11:0] RegHold = 12'h014;
  localparam bit [11:0] RegStatus = 12'h018;
  localparam bit [11:0] RegRunIdle = 12'h01C;
  localparam bit [11:0] RegIrqEnable = 12'h020;
  localparam bit [11:0] RegIrqStatus = 12'h024;
  localparam bit [11:0] RegErrSticky = 12'h028;
  localparam bit [11:0] RegTimeLo = 12'h030;
  localparam bit [11:0] RegTimeHi = 12'h034;
  localparam bit [11:0] RegInputBase = 12'h100;
  localparam bit [31:0] IdValue = 32'h4150464E;
  localparam bit [31:0] VersionValue = 32'h00010100;
  localparam bit [15:0] RunIdleReset = 16'd256;
  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespSlverr = 2'b10;

  function automatic bit [31:0] sat_inc(bit [31:0] value);
    return (value == 32'hFFFF_FFFF) ? value : value + 32'd1;
  endfunction

  // The opening or closing SOURCE record of a run.
  function automatic record_t source_record(int source, bit close, bit [63:0] time_value);
    record_t rec = '0;
    rec[3:0] = RecSource;
    rec[6:4] = 3'(source);
    rec[8] = close;
    rec[127:64] = time_value;
    return rec;
  endfunction

  // ---------------------------------------------------------------- one input
  class input_model;
    int             depth;
    record_t        fifo_data  [$];
    bit             fifo_last  [$];
    bit             in_session;
    bit      [31:0] passed,         discarded, stalled,         malformed;
    // combinational values of the current cycle (after evaluate)
    bit             tready,         take,      write,           discard;
    bit             err_type,       err_first, err_end_no_last;
    // inputs of the current cycle
    bit             cur_tvalid,     cur_tlast, cur_enable;
    record_t        cur_tdata;

    function new(int depth_value);
      depth = depth_value;
      reset();
    endfunction

    function void reset();
      fifo_data.delete();
      fifo_last.delete();
      in_session = 0;
      passed = 0;
      discarded = 0;
      stalled = 0;
      malformed = 0;
      tready = 0;
      take = 0;
      write = 0;
      discard = 0;
      err_type = 0;
      err_first = 0;
      err_end_no_last = 0;
    endfunction

    // A cycle with rst_n low: tready is 0 (a record taken then would be cleared with the
    // FIFO), nothing is taken, and the state holds its reset values at the end of the cycle.
    function void reset_cycle();
      reset();
      tready = 0;
    endfunction

    function int level();
      return fifo_data.size();
    endfunction

    function bit q_valid();
      return fifo_data.size() > 0;
    endfunction

    function bit q_final();
      return fifo_data.size() == 1 && !write;
    endfunction

    function bit q_last();
      return fifo_data.size() > 0 ? fifo_last[0] : 1'b0;
    endfunction

    function record_t q_data();
      return fifo_data.size() > 0 ? fifo_data[0] : '0;
    endfunction

    function void evaluate(bit tvalid, record_t tdata, bit tlast, bit enable);
      bit [3:0] rtype = tdata[3:0];
      cur_tvalid = tvalid;
      cur_tdata = tdata;
      cur_tlast = tlast;
      cur_enable = enable;
      // out of reset (a reset cycle is reset_cycle): room from the registered level only
      tready = !enable || (fifo_data.size() < depth);
      take = tvalid && tready;
      write = take && enable;
      discard = take && !enable;
      err_type = 0;
      err_first = 0;
      err_end_no_last = 0;
      if (write) begin
        if (rtype == 4'd0 || rtype >= 4'd8) err_type = 1;
        else if (!in_session && rtype != RecStart) err_first = 1;
        else if (rtype == RecEnd && !tlast) err_end_no_last = 1;
      end
    endfunction

    function bit malformed_now();
      return err_type || err_first || err_end_no_last;
    endfunction

    // End of the cycle: the pop (from the arbiter), the write, the session state, the counters.
    function void commit(bit pop, bit counter_clear);
      bit [3:0] rtype = cur_tdata[3:0];
      if (pop) begin
        if (fifo_data.size() == 0) $fatal(1, "funnel reference: pop of an empty input");
        void'(fifo_data.pop_front());
        void'(fifo_last.pop_front());
      end
      // a malformed record is stored with its type rewritten to MALFORMED
      if (write) begin
        record_t stored = cur_tdata;
        if (malformed_now()) stored[3:0] = RecMalformed;
        fifo_data.push_back(stored);
        fifo_last.push_back(cur_tlast);
      end
      if (!cur_enable) in_session = 0;
      else if (write && !err_type) begin
        if (rtype == RecStart) in_session = 1;
        else if (rtype == RecEnd) in_session = 0;
        else in_session = 1;
      end
      passed = counter_clear ? 32'(write) : (write ? sat_inc(passed) : passed);
      discarded = counter_clear ? 32'(discard) : (discard ? sat_inc(discarded) : discarded);
      stalled = counter_clear ?
          32'(cur_tvalid && !tready) : ((cur_tvalid && !tready) ? sat_inc(stalled) : stalled);
      malformed = counter_clear ?
          32'(malformed_now()) : (malformed_now() ? sat_inc(malformed) : malformed);
    endfunction
  endclass

  // ---------------------------------------------------------------- arbiter and run framer
  class arbiter_model;
    int n;
    bit run_open;
    int run_source;
    int run_count;
    int idle_count;
    // the cycle is idle: a run open and its input not queued
    bit cur_idle;
    // the beat offered in the current cycle (after evaluate)
    bit out_valid;
    record_t out_data;
    bit out_last;
    int out_tid;
    bit offer_is_record;  // the head of run_source; popped on emission
    bit offer_ends;  // the run ends with this beat
    bit offer_opens;  // an opening SOURCE record for out_tid

    function new(int sources);
      n = sources;
      reset();
    endfunction

    function void reset();
      run_open = 0;
      run_source = n - 1;
      run_count = 0;
      idle_count = 0;
      cur_idle = 0;
      out_valid = 0;
      out_data = '0;
      out_last = 0;
      out_tid = 0;
      offer_is_record = 0;
      offer_ends = 0;
      offer_opens = 0;
    endfunction

    // q_* and enable are bit vectors with input i at bit i; data is input i's head record.
    function void evaluate(bit [7:0] q_valid, bit [7:0] q_final, bit [7:0] q_last,
                           record_t q_data[MaxSources], bit [7:0] enable, bit [15:0] hold,
                           bit [15:0] run_idle, bit [63:0] ts_value);
      out_valid = 0;
      out_data = '0;
      out_last = 0;
      out_tid = run_source;
      offer_is_record = 0;
      offer_ends = 0;
      offer_opens = 0;
      cur_idle = run_open && !q_valid[run_source];
      if (run_open) begin
        int s = run_source;
        bit others = 0;
        bit idle_reached = cur_idle && (run_idle != 0) && (idle_count + 1 >= int'(run_idle));
        for (int i = 0; i < n; i++) if (i != s && q_valid[i]) others = 1;
        if (q_valid[s]) begin
          bit hold_reached = (hold != 0) && (run_count + 1 >= int'(hold));
          bit ends = (q_final[s] && !enable[s]) ||
              (others && (q_last[s] || q_final[s] || hold_reached));
          out_valid = 1;
          out_data = q_data[s];
          out_last = ends;
          offer_is_record = 1;
          offer_ends = ends;
        end else if (others || !enable[s] || idle_reached) begin
          out_valid  = 1;
          out_data   = source_record(s, 1'b1, ts_value);
          out_last   = 1;
          offer_ends = 1;
        end
      end else begin
        for (int k = 1; k <= n; k++) begin
          int i = (run_source + k) % n;
          if (q_valid[i]) begin
            out_valid = 1;
            out_tid = i;
            out_data = source_record(i, 1'b0, ts_value);
            out_last = 0;
            offer_opens = 1;
            break;
          end
        end
      end
    endfunction

    // End of the cycle; returns the input popped (-1 for none).
    function int commit(bit out_ready);
      int popped = -1;
      // the idle count follows every cycle, out_ready low included
      if (cur_idle && !(out_valid && out_ready))
        idle_count = (idle_count < 65535) ? idle_count + 1 : 65535;
      else idle_count = 0;
      if (!(out_valid && out_ready)) return -1;
      if (offer_opens) begin
        run_open   = 1;
        run_source = out_tid;
        run_count  = 0;
      end else begin
        if (offer_is_record) begin
          popped = run_source;
          if (run_count < 65535) run_count++;
        end
        if (offer_ends) run_open = 0;
      end
      return popped;
    endfunction
  endclass

  // ---------------------------------------------------------------- the whole funnel
  class funnel_model;
    int n;
    int width;
    int in_depth;
    input_model inputs[MaxSources];
    arbiter_model arb;
    // output slice (apron_axis_master), the tid beside the record
    bit m_tvalid;
    record_t m_tdata;
    bit m_tlast;
    int m_tid;
    bit out_ready;
    // timebase
    bit [63:0] count;
    bit in_reset;  // the current cycle has rst_n low
    // registers
    bit [7:0] enable;
    bit [15:0] hold;
    bit [15:0] run_idle;
    bit irq_enable;
    bit irq_status;
    bit [23:0] sticky;
    bit [31:0] time_hi;
    bit irq;
    // writes performed this cycle, applied at commit
    bit w_enable_valid;
    bit [7:0] w_enable;
    bit [15:0] w_hold;
    bit [1:0] w_hold_bytes;
    bit [15:0] w_run_idle;
    bit [1:0] w_run_idle_bytes;
    bit w_irq_enable_valid, w_irq_enable;
    bit w_irq_clear;
    bit [23:0] w_sticky_clear;
    bit counter_clear;
    bit [31:0] w_time_hi;
    bit w_time_hi_valid;
    // statistics
    longint emitted_source_beats;
    longint emitted_record_beats;

    function new(int sources, int tdata_width, int depth);
      n = sources;
      width = tdata_width;
      in_depth = depth;
      for (int i = 0; i < MaxSources; i++) inputs[i] = new(depth);
      arb = new(sources);
      reset();
    endfunction

    function bit [7:0] source_mask();
      return 8'((1 << n) - 1);
    endfunction

    function bit [31:0] param_word();
      return 32'(n) | ((width == 256) ? 32'h10 : 32'h0) | (32'(in_depth) << 8);
    endfunction

    // A cycle with rst_n low: the outputs of a reset cycle (ts_value all ones, every tready
    // 0), and the reset values at its end.
    function void reset_cycle();
      reset();
      for (int i = 0; i < MaxSources; i++) inputs[i].reset_cycle();
      in_reset = 1;
    endfunction

    function void reset();
      for (int i = 0; i < MaxSources; i++) inputs[i].reset();
      arb.reset();
      in_reset = 0;
      m_tvalid = 0;
      m_tdata = '0;
      m_tlast = 0;
      m_tid = 0;
      count = 0;
      enable = source_mask();
      hold = 16'd16;
      run_idle = RunIdleReset;
      irq_enable = 0;
      irq_status = 0;
      sticky = 0;
      time_hi = 0;
      irq = 0;
      clear_writes();
    endfunction

    function void clear_writes();
      w_enable_valid = 0;
      w_enable = 0;
      w_hold = 0;
      w_hold_bytes = 0;
      w_run_idle = 0;
      w_run_idle_bytes = 0;
      w_irq_enable_valid = 0;
      w_irq_enable = 0;
      w_irq_clear = 0;
      w_sticky_clear = 0;
      counter_clear = 0;
      w_time_hi_valid = 0;
      w_time_hi = 0;
    endfunction

    function bit [63:0] ts_value();
      return in_reset ? 64'hFFFF_FFFF_FFFF_FFFF : count;
    endfunction

    // Combinational values of the cycle from its inputs (input i's tdata at [i*RecBits +: width]).
    function void evaluate(bit [7:0] s_tvalid, record_t s_tdata[MaxSources], bit [7:0] s_tlast,
                           bit m_tready);
      bit [7:0] q_valid, q_final, q_last;
      record_t q_data[MaxSources];
      in_reset = 0;
      for (int i = 0; i < n; i++) begin
        inputs[i].evaluate(s_tvalid[i], s_tdata[i], s_tlast[i], enable[i]);
        q_valid[i] = inputs[i].q_valid();
        q_final[i] = inputs[i].q_final();
        q_last[i]  = inputs[i].q_last();
        q_data[i]  = inputs[i].q_data();
      end
      for (int i = n; i < MaxSources; i++) begin
        q_valid[i] = 0;
        q_final[i] = 0;
        q_last[i]  = 0;
        q_data[i]  = '0;
      end
      out_ready = !m_tvalid || m_tready;
      arb.evaluate(q_valid, q_final, q_last, q_data, enable, hold, run_idle, count);
    endfunction

    function bit tready(int i);
      return !in_reset && inputs[i].tready;
    endfunction

    function bit register_mapped(bit [11:0] addr, output bit read_only);
      bit [11:0] a = {addr[11:2], 2'b00};
      read_only = 0;
      case (a)
        RegId, RegVersion, RegParam, RegStatus, RegTimeLo, RegTimeHi: begin
          read_only = 1;
          return 1;
        end
        RegCtrl, RegHold, RegRunIdle, RegIrqEnable, RegIrqStatus, RegErrSticky: return 1;
        default: begin
          if (a >= RegInputBase && a < RegInputBase + 12'(16 * n)) begin
            read_only = 1;
            return 1;
          end
          return 0;
        end
      endcase
    endfunction

    function bit [23:0] sticky_mask();
      bit [7:0] m = source_mask();
      return {m, m, m};
    endfunction

    // A read performed in this cycle (the AR handshake cycle): state at the start of the cycle.
    function bit [1:0] read(bit [11:0] addr, output bit [31:0] data);
      bit read_only;
      bit [11:0] a = {addr[11:2], 2'b00};
      data = 0;
      if (!register_mapped(addr, read_only)) return RespSlverr;
      case (a)
        RegId: data = IdValue;
        RegVersion: data = VersionValue;
        RegParam: data = param_word();
        RegCtrl: data = {24'h0, enable & source_mask()};
        RegHold: data = {16'h0, hold};
        RegRunIdle: data = {16'h0, run_idle};
        RegStatus: begin
          data[2:0] = 3'(arb.run_source);
          data[3]   = arb.run_open;
          for (int i = 0; i < n; i++) begin
            data[8+i]  = inputs[i].in_session;
            data[16+i] = inputs[i].q_valid();
          end
        end
        RegIrqEnable: data = {31'h0, irq_enable};
        RegIrqStatus: data = {31'h0, irq_status};
        RegErrSticky: data = {8'h0, sticky & sticky_mask()};
        RegTimeLo: begin
          data = count[31:0];
          w_time_hi_valid = 1;
          w_time_hi = count[63:32];
        end
        RegTimeHi: data = time_hi;
        default: begin
          int i = (int'(a) - int'(RegInputBase)) / 16;
          case (a[3:2])
            2'd0: data = inputs[i].passed;
            2'd1: data = inputs[i].discarded;
            2'd2: data = inputs[i].stalled;
            default: data = inputs[i].malformed;
          endcase
        end
      endcase
      return RespOkay;
    endfunction

    // A write performed in this cycle: it takes effect at the end of the cycle.
    function bit [1:0] write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      bit read_only;
      bit [11:0] a = {addr[11:2], 2'b00};
      if (!register_mapped(addr, read_only) || read_only) return RespSlverr;
      case (a)
        RegCtrl: begin
          if (strb[0]) begin
            w_enable_valid = 1;
            w_enable = data[7:0] & source_mask();
          end
          if (strb[1] && data[8]) counter_clear = 1;
        end
        RegHold: begin
          w_hold = data[15:0];
          w_hold_bytes = strb[1:0];
        end
        RegRunIdle: begin
          w_run_idle = data[15:0];
          w_run_idle_bytes = strb[1:0];
        end
        RegIrqEnable: begin
          if (strb[0]) begin
            w_irq_enable_valid = 1;
            w_irq_enable = data[0];
          end
        end
        RegIrqStatus: if (strb[0] && data[0]) w_irq_clear = 1;
        RegErrSticky: begin
          for (int b = 0; b < 3; b++) if (strb[b]) w_sticky_clear[8*b+:8] = data[8*b+:8];
        end
        default: ;
      endcase
      return RespOkay;
    endfunction

    // End of the cycle; returns the arbiter's emission for the statistics (-1 none, 0 SOURCE, 1 record).
    function int commit(bit m_tready);
      bit [23:0] err_events = 0;
      bit any_malformed = 0;
      int popped;
      int emitted = -1;
      bit irq_next = irq_status && irq_enable;
      // the arbiter and the slice see the same out_ready
      if (arb.out_valid && out_ready) begin
        emitted = arb.offer_is_record ? 1 : 0;
        if (emitted == 1) emitted_record_beats++;
        else emitted_source_beats++;
      end
      // slice
      if (out_ready) begin
        if (arb.out_valid) begin
          m_tvalid = 1;
          m_tdata  = arb.out_data;
          m_tlast  = arb.out_last;
          m_tid    = arb.out_tid;
        end else m_tvalid = 0;
      end
      popped = arb.commit(out_ready);
      for (int i = 0; i < n; i++) begin
        err_events[i]    = inputs[i].err_type;
        err_events[8+i]  = inputs[i].err_first;
        err_events[16+i] = inputs[i].err_end_no_last;
        if (inputs[i].malformed_now()) any_malformed = 1;
        inputs[i].commit(popped == i, counter_clear);
      end
      // registers
      if (w_enable_valid) enable = w_enable;
      if (w_hold_bytes[0]) hold[7:0] = w_hold[7:0];
      if (w_hold_bytes[1]) hold[15:8] = w_hold[15:8];
      if (w_run_idle_bytes[0]) run_idle[7:0] = w_run_idle[7:0];
      if (w_run_idle_bytes[1]) run_idle[15:8] = w_run_idle[15:8];
      if (w_irq_enable_valid) irq_enable = w_irq_enable;
      sticky = (sticky & ~w_sticky_clear) | err_events;
      irq_status = (irq_status && !w_irq_clear) || any_malformed;
      if (w_time_hi_valid) time_hi = w_time_hi;
      irq   = irq_next;
      count = count + 64'd1;
      clear_writes();
      return emitted;
    endfunction
  endclass

endpackage
