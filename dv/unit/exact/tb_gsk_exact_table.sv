module tb_gsk_exact_table;
  import gsk_pkg::*;

  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int INIT_LIMIT = 2_100;
  localparam int FAMILY_SIZE = 12;
  localparam int KERNEL_BITS = 6;

  typedef struct {
    trig_id_t id;
    gen_tag_t tag;
  } model_entry_t;

  typedef struct {
    model_entry_t entries[$];
    bit           mark_valid;
    gen_tag_t     mark_tag;
  } model_bucket_t;

  typedef struct {
    exact_req_t    req;
    bit            checked;
    exact_result_e expected;
    int            ins_mark;
  } lkp_expect_t;

  typedef struct {
    exact_req_t req;
    logic [EXACT_BUCKET_W-1:0] bucket0;
    logic [EXACT_BUCKET_W-1:0] bucket1;
  } ins_expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  logic lkp_valid = 1'b0;
  logic lkp_ready;
  exact_req_t lkp = '0;
  logic lkp_rsp_valid;
  exact_rsp_t lkp_rsp;
  logic ins_valid = 1'b0;
  logic ins_ready;
  exact_req_t ins = '0;
  logic ins_rsp_valid;
  exact_ins_rsp_t ins_rsp;
  logic scrub_valid = 1'b0;
  logic scrub_ready;
  gen_tag_t scrub_tag = '0;
  logic scrub_busy;
  logic init_done;
  logic lkp_ready_seen = 1'b0;
  logic ins_ready_seen = 1'b0;
  logic [XST_COUNT-1:0] stat;

  gsk_exact_table dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_lkp_valid    (lkp_valid),
      .o_lkp_ready    (lkp_ready),
      .i_lkp          (lkp),
      .o_lkp_rsp_valid(lkp_rsp_valid),
      .o_lkp_rsp      (lkp_rsp),
      .i_ins_valid    (ins_valid),
      .o_ins_ready    (ins_ready),
      .i_ins          (ins),
      .o_ins_rsp_valid(ins_rsp_valid),
      .o_ins_rsp      (ins_rsp),
      .i_scrub_valid  (scrub_valid),
      .o_scrub_ready  (scrub_ready),
      .i_scrub_tag    (scrub_tag),
      .o_scrub_busy   (scrub_busy),
      .o_init_done    (init_done),
      .o_stat         (stat)
  );

  always #1.6 clk = ~clk;

  // reference model, one associative array per bank keyed by bucket
  model_bucket_t model[EXACT_BANKS][int];
  lkp_expect_t lkp_queue[$];
  ins_expect_t ins_queue[$];
  int checks = 0;
  int lookups_checked = 0;
  int lookups_unchecked = 0;
  int inserts_checked = 0;
  int overflow_inserts = 0;
  int found_results = 0;
  int full_results = 0;
  int overflow_results = 0;
  int scrubs_done = 0;
  int stat_lookups = 0;
  int stat_inserts = 0;
  int next_entry = 0;
  int ins_accepted = 0;
  int ins_history_b0[int];
  int ins_history_b1[int];
  int seed = 1;

  trig_id_t kernel[$];
  trig_id_t family[$];

  function automatic int bucket_of(trig_id_t id, int bank);
    return int'(gsk_hash_pkg::exact_hash(id, unsigned'(bank)));
  endfunction

  function automatic bit live(gen_tag_t tag, gen_tag_t cur);
    return tag == cur || tag == gen_tag_t'(cur - 2'd1);
  endfunction

  function automatic int live_count(int bank, int bucket, gen_tag_t cur);
    int count = 0;
    if (!model[bank].exists(bucket)) return 0;
    foreach (model[bank][bucket].entries[i]) begin
      if (live(model[bank][bucket].entries[i].tag, cur)) count++;
    end
    return count;
  endfunction

  function automatic bit mark_live(int bank, int bucket, gen_tag_t cur);
    if (!model[bank].exists(bucket)) return 0;
    return model[bank][bucket].mark_valid && live(model[bank][bucket].mark_tag, cur);
  endfunction

  function automatic exact_result_e model_lookup(exact_req_t req);
    int b0 = bucket_of(req.id, 0);
    int b1 = bucket_of(req.id, 1);
    int buckets[2] = '{b0, b1};
    for (int bank = 0; bank < EXACT_BANKS; bank++) begin
      if (model[bank].exists(buckets[bank])) begin
        foreach (model[bank][buckets[bank]].entries[i]) begin
          if (model[bank][buckets[bank]].entries[i].id == req.id && live(
                  model[bank][buckets[bank]].entries[i].tag, req.cur_tag
              ))
            return EXACT_FOUND;
        end
      end
    end
    if (mark_live(0, b0, req.cur_tag) || mark_live(1, b1, req.cur_tag)) return EXACT_OVERFLOW;
    if (live_count(
            0, b0, req.cur_tag
        ) == EXACT_WAYS && live_count(
            1, b1, req.cur_tag
        ) == EXACT_WAYS)
      return EXACT_FULL;
    return EXACT_NEW;
  endfunction

  // insert into the emptier bank, bank 0 on a tie; dead entries free their way
  function automatic bit model_insert(exact_req_t req);
    int buckets[2];
    int free[2];
    int bank;
    model_entry_t entry;
    model_bucket_t fresh;
    fresh.mark_valid = 0;
    fresh.mark_tag = '0;
    buckets[0] = bucket_of(req.id, 0);
    buckets[1] = bucket_of(req.id, 1);
    for (int b = 0; b < EXACT_BANKS; b++) begin
      free[b] = EXACT_WAYS - live_count(b, buckets[b], req.cur_tag);
    end
    if (free[0] == 0 && free[1] == 0) begin
      for (int b = 0; b < EXACT_BANKS; b++) begin
        if (!model[b].exists(buckets[b])) model[b][buckets[b]] = fresh;
        model[b][buckets[b]].mark_valid = 1;
        model[b][buckets[b]].mark_tag   = req.cur_tag;
      end
      return 1;
    end
    bank = free[1] > free[0] ? 1 : 0;
    if (!model[bank].exists(buckets[bank])) model[bank][buckets[bank]] = fresh;
    for (int i = model[bank][buckets[bank]].entries.size() - 1; i >= 0; i--) begin
      if (!live(model[bank][buckets[bank]].entries[i].tag, req.cur_tag))
        model[bank][buckets[bank]].entries.delete(i);
    end
    entry.id  = req.id;
    entry.tag = req.cur_tag;
    model[bank][buckets[bank]].entries.push_back(entry);
    return 0;
  endfunction

  function automatic void model_scrub(gen_tag_t tag);
    int bucket;
    for (int bank = 0; bank < EXACT_BANKS; bank++) begin
      if (model[bank].first(bucket)) begin
        do begin
          for (int i = model[bank][bucket].entries.size() - 1; i >= 0; i--) begin
            if (model[bank][bucket].entries[i].tag == tag) model[bank][bucket].entries.delete(i);
          end
          if (model[bank][bucket].mark_tag == tag) model[bank][bucket].mark_valid = 0;
        end while (model[bank].next(
            bucket
        ));
      end
    end
  endfunction

  function automatic bit insert_pending_on(exact_req_t req);
    int b0 = bucket_of(req.id, 0);
    int b1 = bucket_of(req.id, 1);
    foreach (ins_queue[i]) begin
      if (int'(ins_queue[i].bucket0) == b0 || int'(ins_queue[i].bucket1) == b1) return 1;
    end
    return 0;
  endfunction

  // kernel vectors of both hashes, from birthday collisions
  task automatic build_family(trig_id_t base);
    trig_id_t seen[int];
    trig_id_t candidate;
    int key;
    kernel = {};
    while (kernel.size() < KERNEL_BITS) begin
      candidate = {$urandom(), $urandom()};
      key = bucket_of(candidate, 0) * EXACT_BUCKETS + bucket_of(candidate, 1);
      if (seen.exists(key) && seen[key] != candidate) begin
        kernel.push_back(seen[key] ^ candidate);
        seen.delete();
      end else begin
        seen[key] = candidate;
      end
    end
    family = {};
    for (int mask = 0; mask < (1 << KERNEL_BITS) && family.size() < FAMILY_SIZE; mask++) begin
      candidate = base;
      for (int bit_index = 0; bit_index < KERNEL_BITS; bit_index++) begin
        if (mask[bit_index]) candidate ^= kernel[bit_index];
      end
      family.push_back(candidate);
    end
    foreach (family[i]) begin
      if (bucket_of(
              family[i], 0
          ) != bucket_of(
              base, 0
          ) || bucket_of(
              family[i], 1
          ) != bucket_of(
              base, 1
          ))
        $fatal(1, "FAIL: family member %0d does not collide", i);
    end
  endtask

  // drivers
  task automatic do_lookup(trig_id_t id, gen_tag_t cur);
    @(negedge clk);
    lkp_valid = 1'b1;
    lkp = '{id: id, entry: entry_t'(next_entry++), cur_tag: cur};
    do @(posedge clk); while (!lkp_ready);
    @(negedge clk);
    lkp_valid = 1'b0;
  endtask

  task automatic do_insert(trig_id_t id, gen_tag_t cur);
    @(negedge clk);
    ins_valid = 1'b1;
    ins = '{id: id, entry: entry_t'(next_entry++), cur_tag: cur};
    do @(posedge clk); while (!ins_ready);
    @(negedge clk);
    ins_valid = 1'b0;
  endtask

  task automatic drain();
    int guard = 0;
    while ((lkp_queue.size() != 0 || ins_queue.size() != 0 || lkp_valid || ins_valid) && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 1000) $fatal(1, "FAIL: responses missing");
    repeat (2) @(posedge clk);
  endtask

  task automatic expect_lookup(trig_id_t id, gen_tag_t cur, exact_result_e want);
    exact_req_t req;
    req = '{id: id, entry: '0, cur_tag: cur};
    if (model_lookup(req) != want)
      $fatal(1, "FAIL: model gives %s, test wants %s", model_lookup(req).name(), want.name());
    do_lookup(id, cur);
    drain();
  endtask

  task automatic do_scrub(gen_tag_t tag);
    @(negedge clk);
    scrub_valid = 1'b1;
    scrub_tag   = tag;
    do @(posedge clk); while (!scrub_ready);
    @(negedge clk);
    scrub_valid = 1'b0;
  endtask

  task automatic wait_scrub();
    int guard = 0;
    @(posedge clk);
    while (scrub_busy && guard < 40_000) begin
      @(posedge clk);
      guard++;
    end
    if (scrub_busy) $fatal(1, "FAIL: scrub not done in %0d cycles", guard);
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    lkp_valid = 1'b0;
    ins_valid = 1'b0;
    scrub_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    lkp_queue = {};
    ins_queue = {};
    for (int bank = 0; bank < EXACT_BANKS; bank++) model[bank].delete();
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    int count = 0;
    @(posedge clk);
    while (!init_done) begin
      if (lkp_ready || ins_ready || scrub_ready) $fatal(1, "FAIL: ready during the init sweep");
      @(posedge clk);
      count++;
      if (count > INIT_LIMIT) $fatal(1, "FAIL: init sweep took over %0d cycles", INIT_LIMIT);
    end
    checks++;
  endtask

  // monitor
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL: watchdog at cycle %0d", cycle);
    if (rst_n) begin
      if (lkp_valid && lkp_ready) begin
        lkp_expect_t expect_item;
        expect_item.req = lkp;
        expect_item.checked = !insert_pending_on(lkp) &&
            !(ins_valid && ins_ready && (bucket_of(ins.id, 0) == bucket_of(lkp.id, 0) ||
                                         bucket_of(ins.id, 1) == bucket_of(lkp.id, 1)));
        expect_item.expected = model_lookup(lkp);
        expect_item.ins_mark = ins_accepted + ((ins_valid && ins_ready) ? 1 : 0);
        lkp_queue.push_back(expect_item);
      end
      if (ins_valid && ins_ready) begin
        ins_history_b0[ins_accepted] = bucket_of(ins.id, 0);
        ins_history_b1[ins_accepted] = bucket_of(ins.id, 1);
        ins_accepted++;
        ins_queue.push_back('{req: ins, bucket0: EXACT_BUCKET_W'(bucket_of(ins.id, 0)),
                            bucket1: EXACT_BUCKET_W'(bucket_of(ins.id, 1))});
      end
      if (scrub_valid && scrub_ready) model_scrub(scrub_tag);
      if (lkp_rsp_valid) begin
        lkp_expect_t head;
        if (lkp_queue.size() == 0) $fatal(1, "FAIL: lookup response without a lookup");
        head = lkp_queue.pop_front();
        if (lkp_rsp.entry != head.req.entry)
          $fatal(
              1,
              "FAIL: lookup answered out of order, entry %0d for %0d",
              lkp_rsp.entry,
              head.req.entry
          );
        // an insert accepted after the lookup may still be issued ahead of it
        for (int seq = head.ins_mark; seq < ins_accepted; seq++) begin
          if (ins_history_b0[seq] == bucket_of(
                  head.req.id, 0
              ) || ins_history_b1[seq] == bucket_of(
                  head.req.id, 1
              ))
            head.checked = 0;
        end
        if (head.checked) begin
          if (lkp_rsp.result != head.expected)
            $fatal(
                1,
                "FAIL: lookup of %h tag %0d gave %s, model %s",
                head.req.id,
                head.req.cur_tag,
                lkp_rsp.result.name(),
                head.expected.name()
            );
          lookups_checked++;
          checks++;
        end else begin
          lookups_unchecked++;
        end
        case (lkp_rsp.result)
          EXACT_FOUND: found_results++;
          EXACT_FULL: full_results++;
          EXACT_OVERFLOW: overflow_results++;
          default: ;
        endcase
      end
      if (ins_rsp_valid) begin
        ins_expect_t head;
        bit want;
        if (ins_queue.size() == 0) $fatal(1, "FAIL: insert response without an insert");
        head = ins_queue.pop_front();
        if (ins_rsp.entry != head.req.entry) $fatal(1, "FAIL: insert answered out of order");
        want = model_insert(head.req);
        if (ins_rsp.overflowed != want)
          $fatal(
              1,
              "FAIL: insert of %h overflowed=%0d, model %0d",
              head.req.id,
              ins_rsp.overflowed,
              want
          );
        if (want) overflow_inserts++;
        inserts_checked++;
        checks++;
      end
      if (stat[XST_LOOKUP]) stat_lookups++;
      if (stat[XST_INSERT]) stat_inserts++;
      if (stat[XST_SCRUB]) scrubs_done++;
    end
  end

  // random traffic on a pool of colliding families and fresh ids
  task automatic random_traffic(int cycles, gen_tag_t cur, int lkp_percent, int ins_percent);
    trig_id_t pool [$];
    trig_id_t bases[4];
    trig_id_t saved[$];
    saved = family;
    for (int f = 0; f < 4; f++) begin
      bases[f] = {$urandom(), $urandom()};
      build_family(bases[f]);
      foreach (family[i]) pool.push_back(family[i]);
    end
    family = saved;
    fork
      begin
        for (int i = 0; i < cycles; i++) begin
          @(negedge clk);
          if (!lkp_valid || lkp_ready_seen) begin
            lkp_valid = ($urandom_range(99) < lkp_percent);
            lkp = '{
                id:
                (
                $urandom_range(3) == 0
                ) ?
                {$urandom(), $urandom()}
                :
                pool[$urandom_range(pool.size()-1)],
                entry: entry_t'(next_entry++),
                cur_tag: cur
            };
          end
        end
        @(negedge clk);
        while (lkp_valid && !lkp_ready_seen) @(negedge clk);
        lkp_valid = 1'b0;
      end
      begin
        for (int i = 0; i < cycles; i++) begin
          @(negedge clk);
          if (!ins_valid || ins_ready_seen) begin
            ins_valid = ($urandom_range(99) < ins_percent);
            ins = '{
                id:
                (
                $urandom_range(1) == 0
                ) ?
                {$urandom(), $urandom()}
                :
                pool[$urandom_range(pool.size()-1)],
                entry: entry_t'(next_entry++),
                cur_tag: cur
            };
          end
        end
        @(negedge clk);
        while (ins_valid && !ins_ready_seen) @(negedge clk);
        ins_valid = 1'b0;
      end
    join
  endtask

  // handshakes seen at the last rising edge
  always @(posedge clk) begin
    lkp_ready_seen <= lkp_valid && lkp_ready;
    ins_ready_seen <= ins_valid && ins_ready;
  end

  initial begin
    trig_id_t base;
    trig_id_t old_ids[$];
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    reset_dut(4);
    wait_init();

    // colliding ids fill both buckets of one pair
    base = {$urandom(), $urandom()};
    build_family(base);
    for (int i = 0; i < 2 * EXACT_WAYS; i++) begin
      do_insert(family[i], 2'd1);
      drain();
    end
    for (int i = 0; i < 2 * EXACT_WAYS; i++) expect_lookup(family[i], 2'd1, EXACT_FOUND);
    expect_lookup(family[8], 2'd1, EXACT_FULL);
    do_insert(family[8], 2'd1);
    drain();
    if (overflow_inserts != 1) $fatal(1, "FAIL: ninth insert did not overflow");
    expect_lookup(family[9], 2'd1, EXACT_OVERFLOW);
    expect_lookup(family[0], 2'd1, EXACT_FOUND);

    // generation aging, tag 1 stays live under tag 2 and dies under tag 3
    expect_lookup(family[0], 2'd2, EXACT_FOUND);
    expect_lookup(family[9], 2'd2, EXACT_OVERFLOW);
    expect_lookup(family[0], 2'd3, EXACT_NEW);
    expect_lookup(family[9], 2'd3, EXACT_NEW);
    do_insert(family[10], 2'd3);
    drain();
    expect_lookup(family[10], 2'd3, EXACT_FOUND);

    // scrub of tag 1, then tag 1 comes back and finds nothing of the old entries
    do_scrub(2'd1);
    random_traffic(300, 2'd3, 60, 30);
    wait_scrub();
    drain();
    expect_lookup(family[0], 2'd1, EXACT_NEW);
    expect_lookup(family[9], 2'd1, EXACT_NEW);
    expect_lookup(family[10], 2'd0, EXACT_FOUND);

    // back-to-back inserts and lookups on one bucket pair
    base = {$urandom(), $urandom()};
    build_family(base);
    fork
      begin
        for (int i = 0; i < FAMILY_SIZE; i++) do_insert(family[i], 2'd0);
      end
      begin
        repeat (3) @(negedge clk);
        for (int i = 0; i < FAMILY_SIZE; i++) do_lookup(family[i], 2'd0);
      end
    join
    drain();
    for (int i = 0; i < FAMILY_SIZE; i++) begin
      do_lookup(family[i], 2'd0);
    end
    drain();

    // random traffic
    for (int round = 0; round < 4; round++) begin
      random_traffic(3000, gen_tag_t'(round), 70, 40);
      drain();
    end

    // scrub under full load
    do_scrub(2'd2);
    random_traffic(2000, 2'd0, 100, 100);
    wait_scrub();
    drain();

    // reset in mid-traffic, then an access right after the sweep
    fork
      random_traffic(200, 2'd1, 80, 60);
      begin
        repeat (97) @(negedge clk);
        do_scrub(2'd3);
      end
    join_none
    repeat (150) @(negedge clk);
    disable fork;
    reset_dut(3);
    wait_init();
    @(negedge clk);
    lkp_valid = 1'b1;
    lkp = '{id: family[0], entry: entry_t'(next_entry++), cur_tag: 2'd0};
    do @(posedge clk); while (!lkp_ready);
    @(negedge clk);
    lkp_valid = 1'b0;
    drain();
    expect_lookup(family[1], 2'd0, EXACT_NEW);

    if (scrubs_done < 2) $fatal(1, "FAIL: %0d scrubs completed", scrubs_done);
    if (full_results == 0 || overflow_results == 0 || found_results == 0)
      $fatal(
          1,
          "FAIL: outcome not covered (found %0d full %0d overflow %0d)",
          found_results,
          full_results,
          overflow_results
      );
    if (stat_inserts < inserts_checked) $fatal(1, "FAIL: insert counter %0d", stat_inserts);
    $display(
        "lookups checked %0d unchecked %0d, inserts %0d (overflow %0d), found %0d full %0d overflow %0d",
        lookups_checked, lookups_unchecked, inserts_checked, overflow_inserts, found_results,
        full_results, overflow_results);
    $display("PASS tb_gsk_exact_table checks=%0d", checks);
    $finish;
  end

endmodule
