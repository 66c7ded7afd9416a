`timescale 1ns / 1ps

module tb_gsk_order_build;
  import gsk_pkg::*;

  localparam int NUM_TPL = 24;
  localparam int WATCHDOG = 600000;

  logic                                           clk = 1'b0;
  logic                                           rst_n = 1'b0;
  logic                                           cfg_valid = 1'b0;
  cfg_req_t                                       cfg_req = '0;
  logic                                           cfg_done;
  cfg_rsp_t                                       cfg_rsp;
  tpl_info_t [NUM_TEMPLATES-1:0]                  tpl_info;
  gsk_risk_pkg::slot_widths_t [NUM_TEMPLATES-1:0] tpl_width;
  logic      [NUM_TEMPLATES-1:0]                  tpl_held = '0;
  tx_req_t   [    NUM_PORTS-1:0]                  tx_req = '0;
  logic      [    NUM_PORTS-1:0]                  grant_valid = '0;
  grant_t    [    NUM_PORTS-1:0]                  grant = '0;
  logic      [    NUM_PORTS-1:0]                  psum_valid;
  csum_t     [    NUM_PORTS-1:0]                  psum;
  logic      [    NUM_PORTS-1:0]                  pay_valid;
  logic      [    NUM_PORTS-1:0]                  pay_ready = '0;
  beat_t     [    NUM_PORTS-1:0]                  pay;
  logic                                           fld_rd_valid;
  entry_t                                         fld_rd_entry;
  logic                                           fld_rd_copy;
  patches_t                                       fld_rd_data;
  logic      [    NUM_PORTS-1:0]                  hseg_rd_valid;
  logic      [    NUM_PORTS-1:0][HSEG_SLOT_W-1:0] hseg_rd_slot;
  logic      [    NUM_PORTS-1:0][HSEG_WORD_W-1:0] hseg_rd_addr;
  logic      [    NUM_PORTS-1:0][           31:0] hseg_rd_data;
  logic      [    OST_COUNT-1:0]                  stat;

  always #1.6 clk = !clk;

  gsk_order_build dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg_valid    (cfg_valid),
      .i_cfg_req      (cfg_req),
      .o_cfg_done     (cfg_done),
      .o_cfg_rsp      (cfg_rsp),
      .o_tpl_info     (tpl_info),
      .o_tpl_width    (tpl_width),
      .i_tpl_held     (tpl_held),
      .i_tx_req       (tx_req),
      .i_grant_valid  (grant_valid),
      .i_grant        (grant),
      .o_psum_valid   (psum_valid),
      .o_psum         (psum),
      .o_pay_valid    (pay_valid),
      .i_pay_ready    (pay_ready),
      .o_pay          (pay),
      .o_fld_rd_valid (fld_rd_valid),
      .o_fld_rd_entry (fld_rd_entry),
      .o_fld_rd_copy  (fld_rd_copy),
      .i_fld_rd_data  (fld_rd_data),
      .o_hseg_rd_valid(hseg_rd_valid),
      .o_hseg_rd_slot (hseg_rd_slot),
      .o_hseg_rd_addr (hseg_rd_addr),
      .i_hseg_rd_data (hseg_rd_data),
      .o_stat         (stat)
  );

  typedef byte byte_q_t[$];

  // reference state
  byte         tpl_bytes              [NUM_TEMPLATES] [ TPL_BYTES];
  int          tpl_len                [NUM_TEMPLATES];
  int          slot_off               [NUM_TEMPLATES] [ NUM_SLOTS];
  int          slot_width             [NUM_TEMPLATES] [ NUM_SLOTS];
  bit          slot_en                [NUM_TEMPLATES] [ NUM_SLOTS];
  logic [31:0] hseg_store             [    NUM_PORTS] [HSEG_SLOTS] [1 << HSEG_WORD_W];

  int          cycle = 0;
  int          checks = 0;
  int          refusals = 0;
  int          counts_seen            [            5];
  int          widths_seen            [            9];
  int          odd_offsets = 0;
  int          width_checks = 0;
  int          default_used = 0;
  bit          both_ports_seen = 1'b0;

  // expected payload bytes and sums per port, in grant order
  typedef struct {
    byte   bytes[$];
    string what;
  } expect_t;
  expect_t pay_expect          [NUM_PORTS]           [$];
  int      psum_expect         [NUM_PORTS]           [$];
  int      psum_due            [NUM_PORTS]           [$];
  string   psum_what           [NUM_PORTS]           [$];
  int      outstanding         [NUM_PORTS];
  int      ready_percent = 100;
  tx_req_t req_q               [NUM_PORTS]           [$];
  int      hseg_next           [NUM_PORTS] = '{0, 0};
  int      next_entry = 0;

  function automatic csum_t ones_sum(input byte data[$]);
    int sum;
    sum = 0;
    for (int i = 0; i < data.size(); i += 2) begin
      int word;
      word = (int'(data[i]) & 8'hff) << 8;
      if (i + 1 < data.size()) word |= int'(data[i+1]) & 8'hff;
      sum += word;
      sum = (sum & 16'hffff) + (sum >> 16);
    end
    return csum_t'(sum);
  endfunction

  // field store, data the cycle after the read
  always @(posedge clk) begin
    if (fld_rd_valid) begin
      for (int k = 0; k < NUM_SLOTS; k++)
      fld_rd_data[k] <= patch_value(int'(fld_rd_entry), int'(fld_rd_copy), k);
    end else begin
      fld_rd_data <= {NUM_SLOTS{64'hdead_beef_dead_beef}};
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      hseg_rd_data[p] <= hseg_rd_valid[p] ? hseg_store[p][hseg_rd_slot[p]][hseg_rd_addr[p]] : 32'hbad0_bad0;
    end
  end

  logic [63:0] patches[NUM_ENTRIES][2][NUM_SLOTS];

  function automatic logic [63:0] patch_value(int entry, int copy, int k);
    return patches[entry][copy][k];
  endfunction

  // configuration bus
  task automatic cfg_access(input bit write, input int addr, input logic [31:0] wdata,
                            output bit err, output logic [31:0] rdata);
    int start;
    cfg_req.write <= write;
    cfg_req.addr <= 16'(addr);
    cfg_req.wdata <= wdata;
    cfg_valid <= 1'b1;
    start = cycle;
    @(posedge clk);
    while (!cfg_done) begin
      @(posedge clk);
      if (cycle - start > 400) $fatal(1, "configuration access to %h hung", addr);
    end
    err   = cfg_rsp.err;
    rdata = cfg_rsp.rdata;
    cfg_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic cfg_write(input int addr, input logic [31:0] wdata, input bit expect_err);
    bit err;
    logic [31:0] rdata;
    cfg_access(1'b1, addr, wdata, err, rdata);
    if (err != expect_err) $fatal(1, "write %h: err %0d, expected %0d", addr, err, expect_err);
    if (err) refusals++;
    checks++;
    if (addr >= 'h8000 && addr < 'h8000 + 16 * NUM_TEMPLATES && addr % 16 != 0)
      check_widths((addr - 'h8000) / 16, addr % 16, wdata, err);
  endtask

  // Exported slot widths: the descriptor's widths as of its last write. A
  // reset keeps the descriptor and with it the widths. A width never written
  // since the start is unknown in the RAM and is not compared.
  gsk_risk_pkg::slot_widths_t width_ram         [NUM_TEMPLATES];
  bit         [NUM_SLOTS-1:0] width_ram_known   [NUM_TEMPLATES];
  gsk_risk_pkg::slot_widths_t width_export      [NUM_TEMPLATES];
  bit         [NUM_SLOTS-1:0] width_export_known[NUM_TEMPLATES];

  function automatic bit widths_match(input int t);
    for (int k = 0; k < NUM_SLOTS; k++)
    if (width_export_known[t][k] && tpl_width[t][k] !== width_export[t][k]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic check_widths(input int t, input int field, input logic [31:0] word,
                              input bit refused);
    if (!refused && (field != 12 || word[0])) begin
      if (field != 12) begin
        for (int half = 0; half < 2; half++) begin
          width_ram[t][field/4*2-2+half] = word[16*half+8+:4];
          width_ram_known[t][field/4*2-2+half] = 1'b1;
        end
      end
      width_export[t] = width_ram[t];
      width_export_known[t] = width_ram_known[t];
    end
    if (!widths_match(t))
      $fatal(1, "template %0d exports widths %h, expected %h", t, tpl_width[t], width_export[t]);
    width_checks++;
  endtask

  // an enabled template never changes the widths the risk check reads
  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NUM_TEMPLATES; t++) begin
        if (tpl_info[t].enabled && !widths_match(t))
          $fatal(1, "template %0d enabled with widths %h, expected %h", t, tpl_width[t],
                 width_export[t]);
      end
    end
  end

  task automatic cfg_read(input int addr, output logic [31:0] rdata);
    bit err;
    cfg_access(1'b0, addr, '0, err, rdata);
    if (err) $fatal(1, "read %h refused", addr);
  endtask

  function automatic logic [31:0] slot_pair(int t, int first);
    logic [31:0] word;
    word = '0;
    for (int half = 0; half < 2; half++) begin
      word[16*half+:8]   = 8'(slot_off[t][first+half]);
      word[16*half+8+:4] = 4'(slot_width[t][first+half]);
      word[16*half+15]   = slot_en[t][first+half];
    end
    return word;
  endfunction

  // base sum: payload with every enabled slot zero
  function automatic csum_t base_sum(int t);
    byte data[$];
    for (int b = 0; b < tpl_len[t]; b++) begin
      bit in_slot;
      in_slot = 1'b0;
      for (int k = 0; k < NUM_SLOTS; k++)
      if (slot_en[t][k] && b >= slot_off[t][k] && b < slot_off[t][k] + slot_width[t][k])
        in_slot = 1'b1;
      data.push_back(in_slot ? 8'h00 : tpl_bytes[t][b]);
    end
    return ones_sum(data);
  endfunction

  task automatic program_template(input int t, input bit enable);
    for (int w = 0; w < 64; w++) begin
      logic [31:0] word;
      for (int i = 0; i < 4; i++) word[8*i+:8] = tpl_bytes[t][4*w+i];
      cfg_write(t * 256 + 4 * w, word, 1'b0);
    end
    cfg_write('h8000 + t * 16, 32'(tpl_len[t]), 1'b0);
    cfg_write('h8004 + t * 16, slot_pair(t, 0), 1'b0);
    cfg_write('h8008 + t * 16, slot_pair(t, 2), 1'b0);
    if (enable) begin
      logic [31:0] rdata;
      cfg_write('h800c + t * 16, 32'd1, 1'b0);
      cfg_read('h800c + t * 16, rdata);
      if (rdata[0] !== 1'b1 || rdata[31:16] !== base_sum(t))
        $fatal(1, "template %0d base sum %h, expected %h", t, rdata[31:16], base_sum(t));
      if (!tpl_info[t].enabled || int'(tpl_info[t].len) != tpl_len[t])
        $fatal(1, "template %0d info wrong", t);
      checks++;
    end
  endtask

  function automatic int enabled_slots(int t);
    int count;
    count = 0;
    for (int k = 0; k < NUM_SLOTS; k++) count += slot_en[t][k];
    return count;
  endfunction

  // length and slot count the scheduler is given
  task automatic check_info(input int t, input string when);
    int slots;
    slots = enabled_slots(t);
    if (int'(tpl_info[t].len) != tpl_len[t] || int'(tpl_info[t].slots) != slots)
      $fatal(
          1,
          "template %0d %s: length %0d, %0d slots, expected %0d and %0d",
          t,
          when,
          tpl_info[t].len,
          tpl_info[t].slots,
          tpl_len[t],
          slots
      );
    checks++;
  endtask

  // random legal layout
  task automatic random_layout(input int t);
    int used[$];
    tpl_len[t] = $urandom_range(1, 256);
    for (int k = 0; k < NUM_SLOTS; k++) begin
      slot_en[t][k] = 1'b0;
      slot_off[t][k] = $urandom_range(0, 255);
      slot_width[t][k] = $urandom_range(1, 8);
      for (int tries = 0; tries < 20 && !slot_en[t][k]; tries++) begin
        int off;
        int width;
        bit clash;
        width = $urandom_range(1, 8);
        if (width > tpl_len[t]) width = tpl_len[t];
        off   = $urandom_range(0, tpl_len[t] - width);
        clash = 1'b0;
        for (int j = 0; j < k; j++)
        if (slot_en[t][j] && off < slot_off[t][j] + slot_width[t][j] && slot_off[t][j] < off + width)
          clash = 1'b1;
        if (!clash && (k == 0 || slot_en[t][k-1]) && $urandom_range(0, 5) != 0) begin
          slot_en[t][k] = 1'b1;
          slot_off[t][k] = off;
          slot_width[t][k] = width;
        end
      end
    end
    for (int b = 0; b < TPL_BYTES; b++) tpl_bytes[t][b] = byte'($urandom);
  endtask

  // expected payload of one order
  function automatic byte_q_t order_bytes(int t, int entry, int copy, int count);
    byte_q_t data;
    for (int b = 0; b < tpl_len[t]; b++) data.push_back(tpl_bytes[t][b]);
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (slot_en[t][k] && k < count) begin
        for (int d = 0; d < slot_width[t][k]; d++)
        data[slot_off[t][k]+d] = patches[entry][copy][k][8*(slot_width[t][k]-1-d)+:8];
      end
    end
    return data;
  endfunction

  // grants, at most two frames outstanding a port like the mac
  task automatic grant_order(input int p, input int t, input int count);
    expect_t e;
    int entry;
    int copy;
    // entries rotate, so field values are never rewritten while an order may still read them
    entry = next_entry % NUM_ENTRIES;
    copy  = (next_entry / NUM_ENTRIES) % 2;
    next_entry++;
    for (int k = 0; k < NUM_SLOTS; k++) patches[entry][copy][k] = {$urandom, $urandom};
    e.bytes = order_bytes(t, entry, copy, count);
    e.what  = $sformatf("template %0d count %0d entry %0d copy %0d", t, count, entry, copy);
    req_q[p].push_back('{is_hseg: 1'b0, session: sess_t'($urandom), entry: entry_t'(entry),
                       copy: copy, tpl: tpl_t'(t), patch_cnt: 3'(count), seq: seq_t'($urandom),
                       len: seg_len_t'(tpl_len[t]), hslot: '0, hsum: '0});
    pay_expect[p].push_back(e);
    psum_expect[p].push_back(int'(ones_sum(e.bytes)));
    psum_what[p].push_back(e.what);
    outstanding[p]++;
    counts_seen[count]++;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (slot_en[t][k] && k < count) begin
        widths_seen[slot_width[t][k]]++;
        if (slot_off[t][k] % 2 == 1) odd_offsets++;
      end
      if (slot_en[t][k] && k >= count) default_used++;
    end
  endtask

  task automatic grant_hseg(input int p, input int slot, input int len);
    expect_t e;
    for (int w = 0; w < (len + 3) / 4; w++) begin
      hseg_store[p][slot][w] = $urandom;
      for (int i = 0; i < 4; i++)
      if (4 * w + i < len) e.bytes.push_back(hseg_store[p][slot][w][8*i+:8]);
    end
    e.what = $sformatf("hseg slot %0d len %0d", slot, len);
    req_q[p].push_back('{is_hseg: 1'b1, session: '0, entry: '0, copy: 1'b0,
                       tpl: tpl_t'($urandom), patch_cnt: '0, seq: '0, len: seg_len_t'(len),
                       hslot: 2'(slot), hsum: ones_sum(e.bytes)});
    pay_expect[p].push_back(e);
    psum_expect[p].push_back(int'(ones_sum(e.bytes)));
    psum_what[p].push_back(e.what);
    outstanding[p]++;
  endtask

  // other classes are granted too and must be ignored
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (grant_valid == 2'b11 && grant[0].class_id == CLS_NEW && grant[1].class_id == CLS_NEW)
      both_ports_seen = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      grant_valid[p] <= req_q[p].size() != 0;
      if (req_q[p].size() != 0) begin
        tx_req[p] <= req_q[p].pop_front();
        grant[p].class_id <= CLS_NEW;
        psum_due[p].push_back(cycle + 1 + 8);
      end else if ($urandom_range(0, 7) == 0) begin
        // grants of the other classes are no business of the builder
        grant_valid[p] <= 1'b1;
        grant[p].class_id <= tx_class_e'($urandom_range(1, 3));
        tx_req[p] <= '{
            is_hseg: 1'b0,
            tpl: tpl_t'($urandom),
            len: seg_len_t'($urandom_range(1, 256)),
            default: '0
        };
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      pay_ready[p] <= $urandom_range(1, 100) <= ready_percent;
    end
  end

  // checkers
  int beat_index[NUM_PORTS];
  int refused_pulses = 0;

  always @(posedge clk) if (rst_n && stat[OST_TPL_REFUSED]) refused_pulses++;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (psum_valid[p]) begin
          if (psum_expect[p].size() == 0) $fatal(1, "port %0d psum without a grant", p);
          if (cycle > psum_due[p][0])
            $fatal(1, "port %0d psum %0d cycles late", p, cycle - psum_due[p][0]);
          if (int'(psum[p]) != psum_expect[p][0])
            $fatal(
                1,
                "port %0d psum %h, expected %h (%s)",
                p,
                psum[p],
                psum_expect[p][0],
                psum_what[p][0]
            );
          void'(psum_expect[p].pop_front());
          void'(psum_due[p].pop_front());
          void'(psum_what[p].pop_front());
          checks++;
        end
        if (psum_due[p].size() != 0 && cycle > psum_due[p][0])
          $fatal(
              1,
              "port %0d psum missing, due %0d, %0d waiting",
              p,
              psum_due[p][0],
              psum_due[p].size()
          );
        if (pay_valid[p] && pay_ready[p]) begin
          int first;
          int n;
          if (pay_expect[p].size() == 0) $fatal(1, "port %0d beat without a frame", p);
          first = 4 * beat_index[p];
          n = pay_expect[p][0].bytes.size() - first;
          for (int i = 0; i < 4; i++) begin
            if (i < n) begin
              if (!pay[p].keep[i] || pay[p].data[8*i+:8] != pay_expect[p][0].bytes[first+i])
                $fatal(
                    1,
                    "port %0d byte %0d is %h, expected %h (%s)",
                    p,
                    first + i,
                    pay[p].data[8*i+:8],
                    pay_expect[p][0].bytes[first+i],
                    pay_expect[p][0].what
                );
            end else if (pay[p].keep[i]) $fatal(1, "port %0d keep beyond the length", p);
          end
          if (pay[p].last != (n <= 4))
            $fatal(
                1,
                "port %0d last on beat %0d of %0d bytes",
                p,
                beat_index[p],
                pay_expect[p][0].bytes.size()
            );
          checks++;
          if (pay[p].last) begin
            void'(pay_expect[p].pop_front());
            beat_index[p] = 0;
            outstanding[p]--;
          end else begin
            beat_index[p]++;
          end
        end
      end
    end
  end

  // stimulus
  task automatic wait_port(input int p);
    int start;
    start = cycle;
    while (outstanding[p] >= 2) begin
      @(posedge clk);
      if (cycle - start > 5000) $fatal(1, "port %0d frames never finished", p);
    end
  endtask

  task automatic drain(input int limit);
    int start;
    start = cycle;
    while (outstanding[0] + outstanding[1] != 0 || psum_expect[0].size() + psum_expect[1].size() != 0) begin
      @(posedge clk);
      if (cycle - start > limit) $fatal(1, "frames did not finish");
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic random_grants(input int count, input bit hsegs);
    for (int i = 0; i < count; i++) begin
      int p;
      p = $urandom_range(0, 1);
      wait_port(p);
      // slots rotate, so a slot is never reused while its frame is outstanding
      if (hsegs && $urandom_range(0, 4) == 0) begin
        grant_hseg(p, hseg_next[p], $urandom_range(1, 300));
        hseg_next[p] = (hseg_next[p] + 1) % HSEG_SLOTS;
      end else begin
        int t;
        t = $urandom_range(0, NUM_TPL - 1);
        grant_order(p, t, $urandom_range(0, 4
                    ) > int'(tpl_info[t].slots) ? int'(tpl_info[t].slots) : $urandom_range(0, 4));
      end
      if ($urandom_range(0, 3) == 0 && outstanding[1-p] < 2) begin
        int t;
        t = $urandom_range(0, NUM_TPL - 1);
        grant_order(1 - p, t, $urandom_range(0, int'(tpl_info[t].slots)));
      end
      @(posedge clk);
      repeat ($urandom_range(0, 6)) @(posedge clk);
    end
  endtask

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: run did not finish");
  end

  initial begin
    logic [31:0] rdata;
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      width_ram[t] = '0;
      width_ram_known[t] = '0;
      width_export[t] = '0;
      width_export_known[t] = '0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // fixed corner templates, then random ones
    for (int t = 0; t < NUM_TPL; t++) random_layout(t);
    tpl_len[0] = 1;
    slot_en[0] = '{1'b1, 1'b0, 1'b0, 1'b0};
    slot_off[0][0] = 0;
    slot_width[0][0] = 1;
    tpl_len[1] = 256;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      slot_en[1][k] = 1'b1;
      slot_off[1][k] = 1 + 9 * k;
      slot_width[1][k] = 8 - k;
    end
    tpl_len[2] = 37;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      slot_en[2][k] = 1'b1;
      slot_off[2][k] = 2 + 8 * k;
      slot_width[2][k] = k + 5;
    end
    tpl_len[3] = 2;
    slot_en[3] = '{1'b0, 1'b0, 1'b0, 1'b0};
    tpl_len[4] = 255;
    slot_en[4] = '{1'b1, 1'b1, 1'b1, 1'b1};
    slot_off[4] = '{247, 0, 100, 9};
    slot_width[4] = '{8, 1, 3, 7};
    for (int t = 0; t < NUM_TPL; t++) program_template(t, 1'b1);

    // directed: every count on the corner templates, both ports
    for (int t = 0; t < 5; t++) begin
      for (int count = 0; count <= int'(tpl_info[t].slots); count++) begin
        wait_port(0);
        grant_order(0, t, count);
        @(posedge clk);
        wait_port(1);
        grant_order(1, t, count);
        @(posedge clk);
      end
    end
    drain(5000);

    // both ports granted in the same cycle
    for (int i = 0; i < 20; i++) begin
      wait_port(0);
      wait_port(1);
      grant_order(0, i % NUM_TPL,
                  4 < int'(tpl_info[i%NUM_TPL].slots) ? 4 : int'(tpl_info[i%NUM_TPL].slots));
      grant_order(1, (i + 3) % NUM_TPL, 0);
      @(posedge clk);
    end
    drain(5000);

    // host segments, odd lengths, long ones
    for (int i = 0; i < 12; i++) begin
      wait_port(i % 2);
      grant_hseg(i % 2, hseg_next[i%2], i < 4 ? i + 1 : $urandom_range(1, 1460));
      hseg_next[i%2] = (hseg_next[i%2] + 1) % HSEG_SLOTS;
      @(posedge clk);
    end
    drain(10000);

    // random traffic with backpressure
    ready_percent = 60;
    random_grants(300, 1'b1);
    drain(10000);
    ready_percent = 100;
    random_grants(200, 1'b1);
    drain(10000);

    // refused writes while enabled
    cfg_write(5 * 256, 32'h1234_5678, 1'b1);
    cfg_write('h8000 + 5 * 16, 32'd10, 1'b1);
    cfg_write('h8004 + 5 * 16, 32'h0, 1'b1);
    cfg_write('h9000, 32'h0, 1'b1);

    // enable of an enabled template
    cfg_write('h800c + 5 * 16, 32'd1, 1'b1);
    cfg_read('h800c + 5 * 16, rdata);
    if (rdata[0] !== 1'b1 || rdata[31:16] !== base_sum(5))
      $fatal(1, "refused enable changed template 5, status %h", rdata);

    // refused while in use: disable with an order stalled in the pipeline
    ready_percent = 0;
    wait_port(0);
    grant_order(0, 6, 0);
    @(posedge clk);
    repeat (10) @(posedge clk);
    cfg_write('h800c + 6 * 16, 32'd0, 1'b0);
    cfg_read('h800c + 6 * 16, rdata);
    if (rdata[1:0] != 2'b10)
      $fatal(1, "template 6 should be in use and disabled, status %h", rdata);
    cfg_write(6 * 256 + 8, 32'h0, 1'b1);
    cfg_write('h8008 + 6 * 16, 32'h0, 1'b1);
    cfg_write('h800c + 6 * 16, 32'd1, 1'b1);
    ready_percent = 100;
    drain(2000);
    tpl_bytes[6][8] = 8'h5a;
    cfg_write(6 * 256 + 8, {tpl_bytes[6][11], tpl_bytes[6][10], tpl_bytes[6][9], 8'h5a}, 1'b0);
    cfg_read(6 * 256 + 8, rdata);
    if (rdata[7:0] != 8'h5a) $fatal(1, "template byte not written");
    cfg_write('h800c + 6 * 16, 32'd1, 1'b0);
    grant_order(0, 6, int'(tpl_info[6].slots));
    @(posedge clk);
    drain(2000);

    // refused layouts: overlap, out of range, empty width
    tpl_len[7] = 20;
    slot_en[7] = '{1'b1, 1'b1, 1'b0, 1'b0};
    slot_off[7] = '{2, 5, 0, 0};
    slot_width[7] = '{4, 2, 1, 1};
    cfg_write('h800c + 7 * 16, 32'd0, 1'b0);
    cfg_write('h8000 + 7 * 16, 32'd20, 1'b0);
    cfg_write('h8004 + 7 * 16, slot_pair(7, 0), 1'b0);
    cfg_write('h800c + 7 * 16, 32'd1, 1'b1);
    slot_off[7][1] = 6;
    slot_en[7][2] = 1'b1;
    slot_off[7][2] = 15;
    slot_width[7][2] = 6;
    cfg_write('h8004 + 7 * 16, slot_pair(7, 0), 1'b0);
    cfg_write('h8008 + 7 * 16, slot_pair(7, 2), 1'b0);
    cfg_write('h800c + 7 * 16, 32'd1, 1'b1);
    slot_width[7][2] = 0;
    cfg_write('h8008 + 7 * 16, slot_pair(7, 2), 1'b0);
    cfg_write('h800c + 7 * 16, 32'd1, 1'b1);
    slot_width[7][2] = 5;
    cfg_write('h8008 + 7 * 16, slot_pair(7, 2), 1'b0);

    // enabled slots must be slots 0 to n - 1
    slot_en[7][1] = 1'b0;
    cfg_write('h8004 + 7 * 16, slot_pair(7, 0), 1'b0);
    cfg_write('h800c + 7 * 16, 32'd1, 1'b1);
    slot_en[7] = '{1'b0, 1'b1, 1'b0, 1'b0};
    cfg_write('h8004 + 7 * 16, slot_pair(7, 0), 1'b0);
    cfg_write('h8008 + 7 * 16, slot_pair(7, 2), 1'b0);
    cfg_write('h800c + 7 * 16, 32'd1, 1'b1);
    cfg_read('h800c + 7 * 16, rdata);
    if (rdata[0] !== 1'b0) $fatal(1, "template 7 enabled with a gap in its slots");
    slot_en[7] = '{1'b1, 1'b1, 1'b1, 1'b0};
    cfg_write('h8004 + 7 * 16, slot_pair(7, 0), 1'b0);
    cfg_write('h8008 + 7 * 16, slot_pair(7, 2), 1'b0);
    cfg_write('h800c + 7 * 16, 32'd1, 1'b0);
    cfg_read('h800c + 7 * 16, rdata);
    if (rdata[31:16] != base_sum(7)) $fatal(1, "template 7 base sum");
    for (int count = 0; count <= 3; count++) begin
      wait_port(1);
      grant_order(1, 7, count);
      @(posedge clk);
    end
    drain(2000);

    // a held template refuses byte, descriptor and enable writes, a disable still applies
    begin
      logic [31:0] word0;
      word0 = {tpl_bytes[3][3], tpl_bytes[3][2], tpl_bytes[3][1], tpl_bytes[3][0]};
      tpl_held[3] = 1'b1;
      @(posedge clk);
      cfg_write('h800c + 3 * 16, 32'd0, 1'b0);
      cfg_read('h800c + 3 * 16, rdata);
      if (rdata[1:0] != 2'b10) $fatal(1, "held template 3 not shown in use, status %h", rdata);
      cfg_write(3 * 256, word0, 1'b1);
      cfg_write('h8000 + 3 * 16, 32'(tpl_len[3]), 1'b1);
      cfg_write('h800c + 3 * 16, 32'd1, 1'b1);
      cfg_read('h800c + 3 * 16, rdata);
      if (rdata[0] !== 1'b0) $fatal(1, "held template 3 enabled");
      tpl_held[3] = 1'b0;
      @(posedge clk);
      cfg_write(3 * 256, word0, 1'b0);
      cfg_write('h800c + 3 * 16, 32'd1, 1'b0);
      cfg_read('h800c + 3 * 16, rdata);
      if (rdata[1:0] != 2'b01) $fatal(1, "template 3 after release, status %h", rdata);
      grant_order(0, 3, int'(tpl_info[3].slots));
      @(posedge clk);
      drain(2000);
      checks++;
    end

    // reset in mid-traffic, then an access and an order right after
    fork
      random_grants(30, 1'b1);
      begin
        repeat (150) @(posedge clk);
        rst_n <= 1'b0;
      end
    join_any
    disable fork;
    for (int p = 0; p < NUM_PORTS; p++) req_q[p].delete();
    repeat (3) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      pay_expect[p].delete();
      psum_expect[p].delete();
      psum_due[p].delete();
      psum_what[p].delete();
      outstanding[p] = 0;
      beat_index[p]  = 0;
    end
    rst_n <= 1'b1;
    @(posedge clk);
    for (int t = 0; t < NUM_TEMPLATES; t++)
    if (tpl_info[t].enabled) $fatal(1, "template %0d still enabled after reset", t);

    // the reset keeps every descriptor
    for (int t = 0; t < NUM_TPL; t++) begin
      logic [31:0] written[3];
      written = '{32'(tpl_len[t]), slot_pair(t, 0), slot_pair(t, 2)};
      for (int w = 0; w < 3; w++) begin
        cfg_read('h8000 + t * 16 + 4 * w, rdata);
        if (rdata != written[w])
          $fatal(1, "template %0d word %0d reads %h, written %h", t, w, rdata, written[w]);
        checks++;
      end
    end
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      width_export[t] = width_ram[t];
      width_export_known[t] = width_ram_known[t];
    end
    for (int t = 0; t < NUM_TPL; t++) begin
      check_info(t, "after reset");
      if (!widths_match(t)) $fatal(1, "template %0d widths %h after reset", t, tpl_width[t]);
    end

    // disable and enable again without rewriting, then an order at every count
    for (int t = 0; t < NUM_TPL; t++) begin
      csum_t expected;
      expected = base_sum(t);
      cfg_write('h800c + t * 16, 32'd0, 1'b0);
      cfg_write('h800c + t * 16, 32'd1, 1'b0);
      cfg_read('h800c + t * 16, rdata);
      if (rdata[1:0] !== 2'b01 || rdata[31:16] !== expected)
        $fatal(1, "template %0d status %h after reset, base sum %h expected", t, rdata, expected);
      check_info(t, "enabled after reset");
    end
    for (int t = 0; t < NUM_TPL; t++) begin
      for (int count = 0; count <= enabled_slots(t); count++) begin
        wait_port(t % 2);
        grant_order(t % 2, t, count);
        @(posedge clk);
      end
    end
    drain(5000);

    // a length written alone keeps the slots
    cfg_write('h800c + 2 * 16, 32'd0, 1'b0);
    tpl_len[2] = 181;
    cfg_write('h8000 + 2 * 16, 32'd181, 1'b0);
    cfg_write('h800c + 2 * 16, 32'd1, 1'b0);
    check_info(2, "after a length write");
    grant_order(0, 2, 4);
    grant_order(1, 2, 2);
    @(posedge clk);
    @(posedge clk);
    drain(2000);

    for (int c = 0; c <= 4; c++)
    if (counts_seen[c] == 0) $fatal(1, "patch count %0d never used", c);
    for (int w = 1; w <= 8; w++) if (widths_seen[w] == 0) $fatal(1, "width %0d never used", w);
    if (refused_pulses != refusals)
      $fatal(1, "%0d refusal pulses for %0d refusals", refused_pulses, refusals);
    if (width_checks == 0) $fatal(1, "exported widths never checked");
    if (odd_offsets == 0 || default_used == 0 || !both_ports_seen || refusals != 16)
      $fatal(
          1,
          "coverage holes: odd %0d default %0d both %0d refusals %0d",
          odd_offsets,
          default_used,
          both_ports_seen,
          refusals
      );
    $display("orders checked, %0d checks, %0d refusals, %0d default slots", checks, refusals,
             default_used);
    $display("PASS");
    $finish;
  end

endmodule
