// Legal random AXI4 traffic for the checker's pins: a master (AW, W, AR, BREADY, RREADY) and a
// slave (AWREADY, WREADY, ARREADY, B, R), each stepped once a cycle from the handshakes of the
// clock edge before, with every burst type, narrow and unaligned bursts, data before its
// address, responses out of order across IDs, interleaved reads, exclusives and back-pressure.
package axi_traffic_pkg;
  import axi_rules_pkg::*;

  localparam int MaxDataW = MaxDataBytes * 8;

  // Every pin of the checked port, at the checker's largest widths.
  typedef struct {
    bit                    port_aresetn;
    bit                    awvalid;
    bit                    awready;
    req_t                  aw;
    bit                    wvalid;
    bit                    wready;
    bit [MaxDataW-1:0]     wdata;
    bit [MaxDataBytes-1:0] wstrb;
    bit                    wlast;
    bit                    bvalid;
    bit                    bready;
    bit [MaxIdW-1:0]       bid;
    bit [1:0]              bresp;
    bit                    arvalid;
    bit                    arready;
    req_t                  ar;
    bit                    rvalid;
    bit                    rready;
    bit [MaxIdW-1:0]       rid;
    bit [MaxDataW-1:0]     rdata;
    bit [1:0]              rresp;
    bit                    rlast;
  } pins_t;

  // The shape of the traffic: percentages unless named otherwise.
  typedef struct {
    int addr_w;
    int data_bytes;
    int id_w;
    int max_writes;
    int max_reads;
    int valid_rate;      // a channel with something to send raises VALID
    int ready_rate;      // READY high in a cycle (each READY drawn alone)
    int ready_hold;      // READY held from the cycle before
    int resp_delay_max;  // cycles the slave may wait before a response is offered
    int w_lead;          // W of a burst may start before its AW handshake
    int narrow;          // a size below the bus width
    int unaligned;       // an INCR or FIXED start not aligned to its size
    int exclusive;
    int fixed;
    int wrap;
    int long_burst;      // an INCR longer than 16 beats
    int near_4k;         // a start close below a 4 KB boundary
    int interleave;      // the slave switches read ID between beats
    int err_resp;        // SLVERR or DECERR
    int exokay;          // EXOKAY to an exclusive
    int strobe_full;     // every lane of the beat strobed
    int id_few;          // IDs drawn from a set of two (more same-ID ordering)
  } shape_t;

  function automatic shape_t default_shape(int addr_w, int data_bytes, int id_w, int max_writes,
                                           int max_reads);
    shape_t s;
    s.addr_w = addr_w;
    s.data_bytes = data_bytes;
    s.id_w = id_w;
    s.max_writes = max_writes;
    s.max_reads = max_reads;
    s.valid_rate = 70;
    s.ready_rate = 60;
    s.ready_hold = 50;
    s.resp_delay_max = 6;
    s.w_lead = 30;
    s.narrow = 35;
    s.unaligned = 30;
    s.exclusive = 8;
    s.fixed = 15;
    s.wrap = 20;
    s.long_burst = 5;
    s.near_4k = 10;
    s.interleave = 40;
    s.err_resp = 8;
    s.exokay = 70;
    s.strobe_full = 60;
    s.id_few = 30;
    return s;
  endfunction

  // AxCACHE codes of the specification's memory-type table (AR and AW alike).
  localparam bit [3:0] LegalCache[10] = '{
      4'b0000,
      4'b0001,
      4'b0010,
      4'b0011,
      4'b0110,
      4'b0111,
      4'b1010,
      4'b1011,
      4'b1110,
      4'b1111
  };

  // A legal request of the given shape.
  function automatic req_t legal_req(rng_c rng, shape_t s);
    req_t req;
    int max_size = log2_bytes(s.data_bytes);
    int kind = int'(rng.below(100));
    longint unsigned number_bytes;
    longint unsigned total;
    addr_t base;
    req.id = (s.id_w >= MaxIdW) ? 8'(rng.next()) : 8'(rng.below(1 << s.id_w));
    if (rng.chance(s.id_few)) req.id = 8'(rng.below(s.id_w == 1 ? 2 : 2));
    req.size = rng.chance(s.narrow) ? 3'(rng.below(max_size + 1)) : 3'(max_size);
    req.lock = 1'b0;
    req.cache = LegalCache[rng.below(10)];
    req.prot = 3'(rng.next());
    req.qos = 4'(rng.next());
    req.region = 4'(rng.next());
    number_bytes = 64'd1 << req.size;
    base = rng.next64();
    if (rng.chance(s.near_4k)) base = (base & ~addr_t'(12'hFFF)) | addr_t'(12'hFFF - rng.below(96));
    base = mask_addr(base, s.addr_w);
    if (rng.chance(s.exclusive)) begin
      // a power of two up to 128 bytes, aligned to its total, at most 16 beats; INCR or WRAP
      req.lock = 1'b1;
      do begin
        req.len = 8'((1 << rng.below(5)) - 1);
        total   = number_bytes * (longint'(req.len) + 1);
      end while (total > 128);
      req.burst = (req.len != 0 && rng.chance(30)) ? BurstWrap : BurstIncr;
      req.addr  = (base / total) * total;
    end else if (kind < s.fixed) begin
      req.burst = BurstFixed;
      req.len   = 8'(rng.below(16));
      req.addr  = rng.chance(s.unaligned) ? base : (base / number_bytes) * number_bytes;
    end else if (kind < s.fixed + s.wrap) begin
      req.burst = BurstWrap;
      req.len   = 8'((2 << rng.below(4)) - 1);
      req.addr  = (base / number_bytes) * number_bytes;
    end else begin
      req.burst = BurstIncr;
      req.len   = rng.chance(s.long_burst) ? 8'(rng.below(256)) : 8'(rng.below(16));
      req.addr  = rng.chance(s.unaligned) ? base : (base / number_bytes) * number_bytes;
      // shorten, then move below the boundary, until it stays inside its 4 KB page
      while (crosses_4k(req, s.addr_w) && req.len > 0) req.len = req.len >> 1;
      if (crosses_4k(req, s.addr_w)) req.addr = (req.addr / number_bytes) * number_bytes;
    end
    if (!addr_legal(req, s.data_bytes, s.addr_w))
      $fatal(1, "traffic: an illegal request was drawn");
    return req;
  endfunction

  // ------------------------------------------------------------------ write and read entries
  class write_c;
    req_t req;
    bit   aw_done;  // AW handshake seen
    bit   aw_shown;  // AWVALID raised
    int   w_beats;  // W beats handshaken
    bit   w_shown;  // a W beat offered
    bit   w_first;  // its AW waits for some of its data
    int   w_first_beats;
    int   serial;
    function new(req_t r, int n);
      req = r;
      serial = n;
    endfunction
    function bit started();
      return aw_shown || w_shown;
    endfunction
    function bit w_complete();
      return w_beats == int'(req.len) + 1;
    endfunction
  endclass

  class read_c;
    req_t   req;
    int     beats;  // R beats handshaken (master) or sent (slave)
    longint ready_at;
    bit     exokay;
    function new(req_t r);
      req = r;
    endfunction
  endclass

  // ------------------------------------------------------------------ master
  class master_c;
    shape_t s;
    rng_c rng;
    write_c writes[$];  // in AW (and so W) order, until their B
    read_c reads[$];  // until their last R
    int aw_next;  // index into writes of the next AW
    int w_next;  // index into writes of the burst W is sending
    int serial;
    bit stop_new;  // no new request (a drain)
    bit aw_taken, w_taken, ar_taken;  // the handshakes of the cycle before
    int scramble_rate = 30;  // payload changes while VALID is low
    int quota_writes, quota_reads;  // requests still to make (-1: no limit)
    // counts
    longint n_writes_done, n_reads_done, n_w_lead, n_narrow, n_unaligned, n_excl;
    longint n_burst[4];
    string error;

    function new(shape_t shape, int unsigned seed);
      s = shape;
      rng = new(seed);
      quota_writes = -1;
      quota_reads = -1;
      reset();
    endfunction

    function void reset();
      writes.delete();
      reads.delete();
      aw_next = 0;
      w_next  = 0;
    endfunction

    function int writes_started();
      int n = 0;
      foreach (writes[k]) if (writes[k].started()) n++;
      return n;
    endfunction

    function void count_req(req_t req);
      n_burst[req.burst]++;
      if (req.size < 3'(log2_bytes(s.data_bytes))) n_narrow++;
      if (req.addr % (64'd1 << req.size) != 0) n_unaligned++;
      if (req.lock) n_excl++;
    endfunction

    // The handshakes of the edge that ended the cycle of `p`.
    function void observe(pins_t p);
      aw_taken = p.awvalid && p.awready;
      w_taken  = p.wvalid && p.wready;
      ar_taken = p.arvalid && p.arready;
      if (p.awvalid && p.awready) begin
        writes[aw_next].aw_done = 1'b1;
        aw_next++;
      end
      if (p.wvalid && p.wready) begin
        write_c w = writes[w_next];
        if (!w.aw_done) n_w_lead++;
        w.w_beats++;
        if (p.wlast != w.w_complete()) error = "master: WLAST out of step";
        if (w.w_complete()) w_next++;
      end
      if (p.bvalid && p.bready) begin
        int hit = -1;
        foreach (writes[k])
        if (hit < 0 && writes[k].aw_done && writes[k].w_complete() && writes[k].req.id == p.bid)
          hit = k;
        if (hit < 0) error = $sformatf("master: B for ID %0h with no complete write", p.bid);
        else begin
          writes.delete(hit);
          aw_next--;
          w_next--;
          n_writes_done++;
        end
      end
      if (p.rvalid && p.rready) begin
        int hit = -1;
        foreach (reads[k]) if (hit < 0 && reads[k].req.id == p.rid) hit = k;
        if (hit < 0) error = $sformatf("master: R for ID %0h with no read", p.rid);
        else begin
          reads[hit].beats++;
          if (p.rlast != (reads[hit].beats == int'(reads[hit].req.len) + 1))
            error = "master: RLAST out of step";
          if (p.rlast) begin
            reads.delete(hit);
            n_reads_done++;
          end
        end
      end
    endfunction

    // The master's pins for the next cycle: p holds this cycle's values on entry, and the
    // handshakes of its edge have been observed.
    function void drive(ref pins_t p);
      // new write requests: one entry ahead of AW at most, within the outstanding limit
      if (!stop_new && quota_writes != 0 && writes.size() < s.max_writes && rng.chance(50)) begin
        req_t   req = legal_req(rng, s);
        write_c w = new(req, serial++);
        w.w_first = rng.chance(s.w_lead);
        w.w_first_beats = 1 + int'(rng.below(int'(req.len) + 1));
        writes.push_back(w);
        count_req(req);
        if (quota_writes > 0) quota_writes--;
      end
      // AW: VALID and payload held until the handshake
      if (p.awvalid && !aw_taken) begin
      end else if (aw_next < writes.size() && rng.chance(
              s.valid_rate
          ) && (!writes[aw_next].w_first ||
                writes[aw_next].w_beats >= writes[aw_next].w_first_beats)) begin
        p.awvalid = 1'b1;
        p.aw = writes[aw_next].req;
        writes[aw_next].aw_shown = 1'b1;
      end else begin
        p.awvalid = 1'b0;
        p.aw = scramble_req(p.aw);
      end
      // W: beats in AW order; a burst's data may lead its address
      if (p.wvalid && !w_taken) begin
      end else if (w_next < writes.size() && rng.chance(
              s.valid_rate
          ) && (writes[w_next].aw_done || writes[w_next].w_first ||
                writes[w_next].w_beats > 0)) begin
        write_c w = writes[w_next];
        lanes_t lanes = beat_lanes(w.req, w.w_beats, s.data_bytes, s.addr_w);
        p.wvalid  = 1'b1;
        p.wlast   = (w.w_beats == int'(w.req.len));
        p.wdata   = {rng.next64(), rng.next64()};
        p.wstrb   = rng.chance(s.strobe_full) ? lanes : lanes & MaxDataBytes'(rng.next());
        w.w_shown = 1'b1;
      end else begin
        p.wvalid = 1'b0;
        p.wdata  = {rng.next64(), rng.next64()};
        p.wstrb  = MaxDataBytes'(rng.next());
        p.wlast  = rng.next() & 1;
      end
      // AR
      if (p.arvalid && !ar_taken) begin
      end else if (!stop_new && quota_reads != 0 && reads.size() < s.max_reads && rng.chance(
              s.valid_rate / 2
          )) begin
        req_t  req = legal_req(rng, s);
        read_c r = new(req);
        count_req(req);
        p.arvalid = 1'b1;
        p.ar = req;
        reads.push_back(r);
        if (quota_reads > 0) quota_reads--;
      end else begin
        p.arvalid = 1'b0;
        p.ar = scramble_req(p.ar);
      end
      p.bready = ready_draw(p.bready);
      p.rready = ready_draw(p.rready);
    endfunction

    function bit ready_draw(bit was);
      if (rng.chance(s.ready_hold)) return was;
      return rng.chance(s.ready_rate);
    endfunction

    // Payload with VALID low is unconstrained: change it now and then.
    function req_t scramble_req(req_t r);
      if (rng.chance(scramble_rate)) begin
        r.id = 8'(rng.next());
        r.addr = mask_addr(rng.next64(), s.addr_w);
        r.len = 8'(rng.next());
        r.size = 3'(rng.next());
        r.burst = 2'(rng.next());
        r.lock = 1'(rng.next());
        r.cache = 4'(rng.next());
      end
      return r;
    endfunction

    function int outstanding();
      return writes.size() + reads.size();
    endfunction
  endclass

  // ------------------------------------------------------------------ slave
  class slave_c;
    shape_t s;
    rng_c rng;
    req_t aws[$];  // AW handshaken, in order, until their last W pairs with them
    int w_bursts_done;  // last W beats not yet paired with an AW
    int w_beat;  // beats of the W burst in progress
    read_c bq[$];  // writes complete (address and last data), waiting for B
    read_c rq[$];  // reads, in AR order
    longint now;
    string error;
    longint n_interleave, n_b_out_of_order, n_r_out_of_order, n_exokay, n_err;
    int last_rid;
    bit r_in_burst;
    bit b_taken, r_taken;  // the handshakes of the cycle before

    function new(shape_t shape, int unsigned seed);
      s   = shape;
      rng = new(seed);
      reset();
    endfunction

    function void reset();
      aws.delete();
      w_bursts_done = 0;
      w_beat = 0;
      bq.delete();
      rq.delete();
      r_in_burst = 1'b0;
      b_taken = 0;
      r_taken = 0;
    endfunction

    function void pair_writes();
      while (aws.size() > 0 && w_bursts_done > 0) begin
        read_c b = new(aws.pop_front());
        b.ready_at = now + rng.below(s.resp_delay_max + 1);
        bq.push_back(b);
        w_bursts_done--;
      end
    endfunction

    function void observe(pins_t p);
      now++;
      b_taken = p.bvalid && p.bready;
      r_taken = p.rvalid && p.rready;
      if (p.awvalid && p.awready) aws.push_back(p.aw);
      if (p.wvalid && p.wready) begin
        w_beat++;
        if (p.wlast) begin
          w_bursts_done++;
          w_beat = 0;
        end
      end
      pair_writes();
      if (p.bvalid && p.bready) begin
        int hit = -1;
        foreach (bq[k]) if (hit < 0 && bq[k].req.id == p.bid) hit = k;
        if (hit != 0) n_b_out_of_order++;
        bq.delete(hit);
      end
      if (p.arvalid && p.arready) begin
        read_c r = new(p.ar);
        r.ready_at = now + rng.below(s.resp_delay_max + 1);
        r.exokay   = p.ar.lock && rng.chance(s.exokay);
        rq.push_back(r);
      end
      if (p.rvalid && p.rready) begin
        int hit = -1;
        foreach (rq[k]) if (hit < 0 && rq[k].req.id == p.rid) hit = k;
        rq[hit].beats++;
        r_in_burst = !p.rlast;
        last_rid   = p.rid;
        if (p.rlast) begin
          if (hit != 0) n_r_out_of_order++;
          rq.delete(hit);
        end
      end
    endfunction

    function bit [1:0] pick_resp(bit exclusive, bit is_exokay);
      if (exclusive && is_exokay) begin
        n_exokay++;
        return RespExokay;
      end
      if (rng.chance(s.err_resp)) begin
        n_err++;
        return rng.chance(50) ? RespSlverr : RespDecerr;
      end
      return RespOkay;
    endfunction

    function void drive(ref pins_t p);
      p.awready = ready_draw(p.awready);
      p.wready  = ready_draw(p.wready);
      p.arready = ready_draw(p.arready);
      // B: the oldest complete write of an ID, IDs in any order
      if (p.bvalid && !b_taken) begin
      end else begin
        int pick = -1;
        int heads[$];
        foreach (bq[k]) begin
          bit first_of_id = 1'b1;
          for (int j = 0; j < k; j++) if (bq[j].req.id == bq[k].req.id) first_of_id = 1'b0;
          if (first_of_id && bq[k].ready_at <= now) heads.push_back(k);
        end
        if (heads.size() > 0 && rng.chance(s.valid_rate)) pick = heads[rng.below(heads.size())];
        if (pick >= 0) begin
          p.bvalid = 1'b1;
          p.bid = bq[pick].req.id;
          p.bresp = pick_resp(bq[pick].req.lock, rng.chance(s.exokay));
        end else begin
          p.bvalid = 1'b0;
          p.bid = 8'(rng.next());
          p.bresp = 2'(rng.next());
        end
      end
      // R: the next beat of the oldest read of an ID; IDs interleave between beats
      if (p.rvalid && !r_taken) begin
      end else begin
        int pick = -1;
        int heads[$];
        foreach (rq[k]) begin
          bit first_of_id = 1'b1;
          for (int j = 0; j < k; j++) if (rq[j].req.id == rq[k].req.id) first_of_id = 1'b0;
          if (first_of_id && rq[k].ready_at <= now) heads.push_back(k);
        end
        if (heads.size() > 0 && rng.chance(s.valid_rate)) begin
          pick = heads[rng.below(heads.size())];
          // mostly stay on the burst in progress unless interleaving
          if (r_in_burst && !rng.chance(s.interleave))
            foreach (heads[k]) if (rq[heads[k]].req.id == last_rid) pick = heads[k];
        end
        if (pick >= 0) begin
          read_c r = rq[pick];
          if (r_in_burst && r.req.id != last_rid) n_interleave++;
          p.rvalid = 1'b1;
          p.rid = r.req.id;
          p.rdata = {rng.next64(), rng.next64()};
          p.rlast = (r.beats == int'(r.req.len));
          p.rresp = r.exokay ? RespExokay : pick_resp(1'b0, 1'b0);
          if (r.exokay) n_exokay++;
          // the slave counts a beat as sent once it is offered; the handshake follows
        end else begin
          p.rvalid = 1'b0;
          p.rid = 8'(rng.next());
          p.rdata = {rng.next64(), rng.next64()};
          p.rlast = 1'(rng.next());
          p.rresp = 2'(rng.next());
        end
      end
    endfunction

    function bit ready_draw(bit was);
      if (rng.chance(s.ready_hold)) return was;
      return rng.chance(s.ready_rate);
    endfunction
  endclass

  // ------------------------------------------------------------------ AXI4-Lite master
  // One write and one read at a time onto the register slave. The slave's protocol is the
  // monitor's: AW and W each held (AWREADY and WREADY high while nothing is held), the write
  // performed in the first cycle with both held and no response waiting, the read performed
  // in its AR handshake cycle; BVALID and RVALID rise at the end of the performing cycle.
  typedef struct {
    bit        awvalid;
    bit        awready;
    bit [11:0] awaddr;
    bit [2:0]  awprot;
    bit        wvalid;
    bit        wready;
    bit [31:0] wdata;
    bit [3:0]  wstrb;
    bit        bvalid;
    bit        bready;
    bit [1:0]  bresp;
    bit        arvalid;
    bit        arready;
    bit [11:0] araddr;
    bit [2:0]  arprot;
    bit        rvalid;
    bit        rready;
    bit [31:0] rdata;
    bit [1:0]  rresp;
  } lite_pins_t;

  typedef struct {
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
    int        tag;   // the caller's: names the access in its log and matches its answer
  } lite_op_t;

  // What the bus did in one cycle: the accesses performed, and the responses taken.
  typedef struct {
    bit        wr_perform;
    bit [11:0] wr_addr;
    bit [31:0] wr_data;
    bit [3:0]  wr_strb;
    int        wr_tag;
    bit        rd_perform;
    bit [11:0] rd_addr;
    int        rd_tag;
    bit        b_taken;
    bit [1:0]  b_resp;
    int        b_tag;
    bit        r_taken;
    bit [31:0] r_data;
    bit [1:0]  r_resp;
    int        r_tag;
  } lite_events_t;

  class lite_master_c;
    rng_c rng;
    lite_op_t wq[$];
    lite_op_t rq[$];
    int ready_rate;
    int valid_rate;
    // the master's channel state
    bit w_busy;  // a write between its first VALID and its B
    bit aw_sent, w_sent;
    lite_op_t wop;
    bit r_busy;
    bit ar_sent;
    lite_op_t rop;
    // the slave's state as its protocol defines it, from the handshakes
    bit aw_held, w_held, b_wait, r_wait;
    int wr_tag_out, rd_tag_out;
    bit [11:0] held_addr;
    bit [31:0] held_data;
    bit [3:0] held_strb;
    string error;
    longint n_writes, n_reads;

    function new(int unsigned seed);
      rng = new(seed);
      ready_rate = 70;
      valid_rate = 80;
      reset();
    endfunction

    function void reset();
      wq.delete();
      rq.delete();
      w_busy  = 0;
      aw_sent = 0;
      w_sent  = 0;
      r_busy  = 0;
      ar_sent = 0;
      aw_held = 0;
      w_held  = 0;
      b_wait  = 0;
      r_wait  = 0;
    endfunction

    function bit idle();
      return wq.size() == 0 && rq.size() == 0 && !w_busy && !r_busy;
    endfunction

    function void push_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, int tag);
      lite_op_t op;
      op.addr = addr;
      op.data = data;
      op.strb = strb;
      op.tag  = tag;
      wq.push_back(op);
    endfunction

    function void push_read(bit [11:0] addr, int tag);
      lite_op_t op;
      op.addr = addr;
      op.data = 0;
      op.strb = 0;
      op.tag  = tag;
      rq.push_back(op);
    endfunction

    // One cycle: lp holds the slave's outputs of this cycle (READYs and responses) and the
    // master's pins of the cycle before; on return it holds this cycle's master pins, and ev
    // what the cycle performs and takes.
    function void step(ref lite_pins_t lp, output lite_events_t ev);
      ev = '{default: 0};
      // the slave's READYs follow from its state
      if (lp.awready != !aw_held)
        error = $sformatf("AXI4-Lite AWREADY %0b with address held %0b", lp.awready, aw_held);
      if (lp.wready != !w_held)
        error = $sformatf("AXI4-Lite WREADY %0b with data held %0b", lp.wready, w_held);
      if (lp.arready != !r_wait)
        error = $sformatf(
            "AXI4-Lite ARREADY %0b with a read response waiting %0b", lp.arready, r_wait
        );
      if (lp.bvalid != b_wait)
        error = $sformatf("AXI4-Lite BVALID %0b, expected %0b", lp.bvalid, b_wait);
      if (lp.rvalid != r_wait)
        error = $sformatf("AXI4-Lite RVALID %0b, expected %0b", lp.rvalid, r_wait);
      // responses
      lp.bready = rng.chance(ready_rate);
      lp.rready = rng.chance(ready_rate);
      if (lp.bvalid && lp.bready) begin
        ev.b_taken = 1;
        ev.b_resp  = lp.bresp;
        ev.b_tag   = wr_tag_out;
      end
      if (lp.rvalid && lp.rready) begin
        ev.r_taken = 1;
        ev.r_data  = lp.rdata;
        ev.r_resp  = lp.rresp;
        ev.r_tag   = rd_tag_out;
      end
      // write request: AW and W in either order or together, each VALID held until taken
      if (!w_busy && wq.size() != 0) begin
        wop = wq.pop_front();
        w_busy = 1;
        aw_sent = 0;
        w_sent = 0;
      end
      if (lp.awvalid && !aw_sent) begin
      end else if (w_busy && !aw_sent && rng.chance(valid_rate)) begin
        lp.awvalid = 1;
        lp.awaddr  = wop.addr;
        lp.awprot  = 3'(rng.next());
      end else begin
        lp.awvalid = 0;
        lp.awaddr  = 12'(rng.next());
      end
      if (lp.wvalid && !w_sent) begin
      end else if (w_busy && !w_sent && rng.chance(valid_rate)) begin
        lp.wvalid = 1;
        lp.wdata  = wop.data;
        lp.wstrb  = wop.strb;
      end else begin
        lp.wvalid = 0;
        lp.wdata  = rng.next();
        lp.wstrb  = 4'(rng.next());
      end
      // read request
      if (!r_busy && rq.size() != 0) begin
        rop = rq.pop_front();
        r_busy = 1;
        ar_sent = 0;
      end
      if (lp.arvalid && !ar_sent) begin
      end else if (r_busy && !ar_sent && rng.chance(valid_rate)) begin
        lp.arvalid = 1;
        lp.araddr  = rop.addr;
        lp.arprot  = 3'(rng.next());
      end else begin
        lp.arvalid = 0;
        lp.araddr  = 12'(rng.next());
      end
      if (lp.awvalid && lp.awready) aw_sent = 1;
      if (lp.wvalid && lp.wready) w_sent = 1;
      // what the slave does with this cycle's pins
      if (aw_held && w_held && !b_wait) begin
        ev.wr_perform = 1;
        ev.wr_addr = held_addr;
        ev.wr_data = held_data;
        ev.wr_strb = held_strb;
        ev.wr_tag = wop.tag;
        wr_tag_out = wop.tag;
        n_writes++;
      end
      if (lp.arvalid && lp.arready) begin
        ev.rd_perform = 1;
        ev.rd_addr = lp.araddr;
        ev.rd_tag = rop.tag;
        rd_tag_out = rop.tag;
        ar_sent = 1;
        n_reads++;
      end
      // the slave's state for the next cycle
      if (lp.awvalid && lp.awready) begin
        aw_held   = 1;
        held_addr = lp.awaddr;
      end
      if (lp.wvalid && lp.wready) begin
        w_held = 1;
        held_data = lp.wdata;
        held_strb = lp.wstrb;
      end
      if (ev.wr_perform) begin
        aw_held = 0;
        w_held  = 0;
      end
      b_wait = ev.wr_perform || (b_wait && !ev.b_taken);
      r_wait = ev.rd_perform || (r_wait && !ev.r_taken);
      if (ev.b_taken) w_busy = 0;
      if (ev.r_taken) r_busy = 0;
    endfunction
  endclass

endpackage
