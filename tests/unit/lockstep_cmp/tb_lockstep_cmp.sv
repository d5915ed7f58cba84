// Unit test of apron_lockstep_cmp against doc/lockstep.rst, "Groups" and "Self-test": every
// group's valid difference and payload difference, payloads under low valids, the EXEC target
// rule, the enables, inactive cycles and the injection of each group; then random pairs.
module tb_lockstep_cmp;
  `include "../../lockstep/lockstep_ref.svh"

  localparam int RandomVectors = 60000;

  logic [LsBundleW-1:0] pri_bundle, shd_bundle;
  logic [LsGroups-1:0] group_en;
  logic active, inject_valid;
  logic [2:0] inject_group;
  wire [LsGroups-1:0] mismatch;

  apron_lockstep_cmp u_cmp (
      .pri_bundle  (pri_bundle),
      .shd_bundle  (shd_bundle),
      .group_en    (group_en),
      .active      (active),
      .inject_valid(inject_valid),
      .inject_group(inject_group),
      .mismatch    (mismatch)
  );

  bit [31:0] rng_state = 32'h0BAD_5EED;
  function automatic bit [31:0] rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  int errors = 0, checks = 0;
  int seen_group[LsGroups];
  int seen_inject_pass = 0, seen_inject_fail = 0, seen_target_ignored = 0;

  // the bits of each field in the bundle, by group: word 0 one-bit fields, then whole words
  function automatic logic [LsBundleW-1:0] group_payload_mask(input int group);
    logic [LsBundleW-1:0] m = '0;
    case (group)
      LsGroupFetch: begin
        m[19:16] = '1;
        m[32*1+:64] = '1;
      end
      LsGroupIssue: begin
        m[23:20] = '1;
        m[32*3+:96] = '1;
      end
      LsGroupExec: begin
        m[LsBitExecKill] = 1'b1;
        m[LsBitExecRedirect] = 1'b1;
        m[32*6+:64] = '1;
      end
      LsGroupWb: begin
        m[28:24] = '1;
        m[32*8+:64] = '1;
      end
      LsGroupDmem: m[LsBitDmemWrite] = 1'b1;
      LsGroupEmpty: ;
      default: m[32*10+:128] = '1;
    endcase
    return m;
  endfunction

  // a random bundle with the unused bits of word 0 zero (the bundle layout has nothing there)
  function automatic logic [LsBundleW-1:0] random_bundle();
    logic [LsBundleW-1:0] b;
    for (int w = 0; w < LsBundleW / 32; w++) b[32*w+:32] = rnd();
    b[15:10] = '0;
    b[31:29] = '0;
    return b;
  endfunction

  task automatic check(input string what);
    logic [LsGroups-1:0] expected;
    #1;
    expected = ls_compare(pri_bundle, shd_bundle, group_en, active, inject_valid, inject_group);
    checks++;
    for (int g = 0; g < LsGroups; g++) if (mismatch[g] === 1'b1) seen_group[g]++;
    if (mismatch !== expected) begin
      errors++;
      if (errors < 12)
        $display(
            "ERROR: %s: mismatch %b, expected %b (group_en %b active %b inject %b/%0d)",
            what,
            mismatch,
            expected,
            group_en,
            active,
            inject_valid,
            inject_group
        );
    end
  endtask

  task automatic directed();
    for (int g = 0; g < LsGroups; g++) begin
      int vbit = ls_valid_bit(g);
      logic [LsBundleW-1:0] mask = group_payload_mask(g);
      // equal sides, then the valid alone differs
      pri_bundle = random_bundle();
      shd_bundle = pri_bundle;
      group_en = 7'h7F;
      active = 1'b1;
      inject_valid = 1'b0;
      inject_group = 3'(g);
      check("equal");
      if (mismatch !== '0) $display("ERROR: equal bundles mismatch");
      shd_bundle[vbit] = ~shd_bundle[vbit];
      check("valid differs");
      if (mismatch !== 7'(1 << g)) begin
        errors++;
        $display("ERROR: group %0d: a valid difference gives %b", g, mismatch);
      end
      // every payload bit differs, both valids high, then both low
      if (g != LsGroupEmpty) begin
        shd_bundle = pri_bundle ^ mask;
        shd_bundle[vbit] = 1'b1;
        pri_bundle[vbit] = 1'b1;
        shd_bundle[LsBitExecRedirect] = pri_bundle[LsBitExecRedirect] ^ (g == LsGroupExec);
        check("payload differs, valids high");
        pri_bundle[vbit] = 1'b0;
        shd_bundle[vbit] = 1'b0;
        check("payload differs, valids low");
        if (mismatch !== '0) begin
          errors++;
          $display("ERROR: group %0d: a payload under low valids mismatches: %b", g, mismatch);
        end
        // each payload bit alone
        for (int b = 0; b < LsBundleW; b++)
        if (mask[b]) begin
          shd_bundle = pri_bundle;
          shd_bundle[vbit] = 1'b1;
          pri_bundle[vbit] = 1'b1;
          pri_bundle[LsBitExecRedirect] = 1'b1;
          shd_bundle[LsBitExecRedirect] = 1'b1;
          shd_bundle[b] = ~shd_bundle[b];
          check($sformatf("group %0d payload bit %0d", g, b));
        end
      end
      // disabled, inactive
      shd_bundle = pri_bundle;
      shd_bundle[vbit] = ~shd_bundle[vbit];
      group_en = ~7'(1 << g);
      check("disabled");
      group_en = 7'h7F;
      active   = 1'b0;
      check("inactive");
      active = 1'b1;
      // the injection restores a valid that differs (a self-test fail), or makes one differ
      inject_valid = 1'b1;
      check("injected over a difference");
      if (mismatch[g] === 1'b0) seen_inject_fail++;
      shd_bundle = pri_bundle;
      check("injected on equal sides");
      if (mismatch[g] === 1'b1) seen_inject_pass++;
      // the injection of a disabled group
      group_en = ~7'(1 << g);
      check("injected, disabled");
      inject_valid = 1'b0;
      group_en = 7'h7F;
    end
    // the EXEC target: compared only with redirect high on both sides
    for (int k = 0; k < 4; k++) begin
      pri_bundle = random_bundle();
      shd_bundle = pri_bundle;
      pri_bundle[LsBitExecFire] = 1'b1;
      shd_bundle[LsBitExecFire] = 1'b1;
      pri_bundle[LsBitExecRedirect] = k[0];
      shd_bundle[LsBitExecRedirect] = k[1];
      shd_bundle[32*6+:64] = ~pri_bundle[32*6+:64];
      check($sformatf("EXEC target, redirect %0d%0d", k[1], k[0]));
      if (k == 0 && mismatch[LsGroupExec] === 1'b0) seen_target_ignored++;
    end
    // inject_group 7 names no group
    pri_bundle   = random_bundle();
    shd_bundle   = pri_bundle;
    inject_valid = 1'b1;
    inject_group = 3'd7;
    check("inject group 7");
    inject_valid = 1'b0;
  endtask

  initial begin
    foreach (seen_group[g]) seen_group[g] = 0;
    directed();
    // random pairs: equal sides with a few fields changed, random valids, enables, injection
    for (int n = 0; n < RandomVectors; n++) begin
      pri_bundle = random_bundle();
      shd_bundle = pri_bundle;
      for (int g = 0; g < LsGroups; g++) begin
        if (rnd() % 6 == 0) shd_bundle[ls_valid_bit(g)] = ~shd_bundle[ls_valid_bit(g)];
        if (rnd() % 6 == 0) begin
          automatic logic [LsBundleW-1:0] mask = group_payload_mask(g);
          automatic int b;
          do b = int'(rnd() % LsBundleW); while (!mask[b] && g != LsGroupEmpty);
          if (g != LsGroupEmpty) shd_bundle[b] = ~shd_bundle[b];
        end
        if (rnd() % 3 == 0) begin
          // payloads under a low valid on both sides
          pri_bundle[ls_valid_bit(g)] = 1'b0;
          shd_bundle[ls_valid_bit(g)] = 1'b0;
        end
      end
      if (rnd() % 4 == 0) for (int w = 1; w < LsBundleW / 32; w++) shd_bundle[32*w+:32] = rnd();
      group_en = rnd() % 3 == 0 ? 7'(rnd()) : 7'h7F;
      active = rnd() % 10 != 0;
      inject_valid = rnd() % 4 == 0;
      inject_group = 3'(rnd());
      check("random");
    end
    $display("tb_lockstep_cmp: %0d checks; mismatches by group %0d %0d %0d %0d %0d %0d %0d",
             checks, seen_group[0], seen_group[1], seen_group[2], seen_group[3], seen_group[4],
             seen_group[5], seen_group[6]);
    foreach (seen_group[g])
    if (seen_group[g] == 0) begin
      errors++;
      $display("ERROR: group %0d never mismatched", g);
    end
    if (seen_inject_pass == 0 || seen_inject_fail == 0 || seen_target_ignored == 0) begin
      errors++;
      $display("ERROR: an injection verdict or the target rule was not exercised");
    end
    if (checks > 0 && errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
