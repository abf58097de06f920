// Unit testbench of dpf_config: APB registers and the commit engine
`timescale 1ns / 1ps

module tb_commit
  import dpf_pkg::*;
#(
    parameter int unsigned N_REGIONS = 6,
    parameter int unsigned N_TRK = 24,
    parameter int unsigned ORBIT_BX = 72
);

  // Events finish early so that held events stay within the in-flight bound of the design
  localparam int DONE_DELAY = 130;
  localparam int COPY_CYCLES = CFG_WORDS;
  localparam int COPY_SLACK = 16;
  localparam int END_SLACK = 24;
  localparam int MAX_REPORTS = 60;
  localparam int ORBIT_CYCLES = ORBIT_BX * BX_CYCLES;
  localparam logic [11:0] REG_SHADOW_KEEP = 12'h40C;

  typedef struct {
    int index;
    logic [31:0] data;
    logic [3:0] strb;
  } write_t;

  typedef struct {
    bit good;
    logic [31:0] crc;
    logic [31:0] expected;
    int first;
    int count;
    logic [31:0] words[CFG_WORDS];
  } image_t;

  typedef struct {
    bit bank;
    int due;
  } event_t;

  logic clk = 1'b0;
  logic rst_core = 1'b1;
  logic rst_apb = 1'b1;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  dpf_timing_if tim ();
  dpf_stat_if stat ();
  dpf_cfg_if cfg ();

  dpf_config #(
      .N_REGIONS(N_REGIONS),
      .N_TRK(N_TRK),
      .N_HAD(16),
      .N_EM(12),
      .N_MU(4),
      .ORBIT_BX(ORBIT_BX)
  ) u_config (
      .clk(clk),
      .rst_core(rst_core),
      .rst_apb(rst_apb),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .tim(tim),
      .stat(stat),
      .cfg(cfg)
  );

  always #5 clk = ~clk;

  int cycle = -1;
  always @(posedge clk) cycle <= cycle + 1;

  int passed = 0;
  int failed = 0;

  function automatic void fail(input string text);
    failed++;
    if (failed <= MAX_REPORTS) $display("FAIL cycle %0d: %s", cycle, text);
  endfunction

  function automatic void expect_eq(input string what, input logic [31:0] seen, input logic [31:0] want);
    if (seen !== want) fail($sformatf("%s: expected %08x, seen %08x", what, want, seen));
    else passed++;
  endfunction

  // Data from the generator
  logic [31:0] default_words[CFG_WORDS];
  logic [31:0] default_crc;
  write_t writes[$];
  image_t images[$];
  int strobe_index[$];
  logic [31:0] strobe_data[$];
  logic [3:0] strobe_strb[$];
  logic [31:0] strobe_expect[$];

  function automatic void load(input string path);
    int fd;
    int code;
    string kind;
    int v[4];
    logic [31:0] h[2];
    image_t img;
    write_t wr;
    int n;
    int regions;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open data file %s", path);
    code = $fscanf(fd, "%s %d %d", kind, regions, n);
    if (code != 3 || kind != "P") $fatal(1, "data file: bad header");
    if (regions != N_REGIONS) $fatal(1, "data file is for %0d regions", regions);
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) $fatal(1, "data file: unexpected end");
      if (kind == "E") break;
      if (kind == "D") begin
        for (int i = 0; i < CFG_WORDS; i++) if ($fscanf(fd, "%h", default_words[i]) != 1) $fatal(1, "bad D line");
      end else if (kind == "C") begin
        if ($fscanf(fd, "%h", default_crc) != 1) $fatal(1, "bad C line");
      end else if (kind == "S") begin
        if ($fscanf(fd, "%d", n) != 1) $fatal(1, "bad S line");
        for (int i = 0; i < n; i++) begin
          code = $fscanf(fd, "%s %d %h %d %h", kind, v[0], h[0], v[1], h[1]);
          if (code != 5 || kind != "s") $fatal(1, "bad s line");
          strobe_index.push_back(v[0]);
          strobe_data.push_back(h[0]);
          strobe_strb.push_back(v[1][3:0]);
          strobe_expect.push_back(h[1]);
        end
      end else if (kind == "I") begin
        code = $fscanf(fd, "%d %d %h %h %d", v[0], v[1], img.crc, img.expected, img.count);
        if (code != 5) $fatal(1, "bad I line");
        img.good = v[1] != 0;
        img.first = writes.size();
        for (int i = 0; i < img.count; i++) begin
          code = $fscanf(fd, "%s %d %h %d", kind, v[0], wr.data, v[1]);
          if (code != 4 || kind != "w") $fatal(1, "bad w line in image %0d", images.size());
          wr.index = v[0];
          wr.strb = v[1][3:0];
          writes.push_back(wr);
        end
        code = $fscanf(fd, "%s", kind);
        if (code != 1 || kind != "M") $fatal(1, "missing M line in image %0d", images.size());
        for (int i = 0; i < CFG_WORDS; i++) if ($fscanf(fd, "%h", img.words[i]) != 1) $fatal(1, "bad M line");
        images.push_back(img);
      end else begin
        $fatal(1, "data file: unknown line kind %s", kind);
      end
    end
    $fclose(fd);
  endfunction

  // Timing source
  bit tim_on = 1'b0;
  int tim_base = 0;
  bit boundary_now;
  bit hold_done = 1'b0;
  bit hold_all = 1'b0;
  bit done_flags = 1'b0;
  event_t events[$];
  int inflight[2];
  int last_busy[2];
  bit busy_before[2];
  int last_done = -10;
  int slots_seen = 0;

  function automatic bit is_boundary(input int offset);
    return offset >= int'(SLOT_CYCLES) && offset % int'(SLOT_CYCLES) == 0 && (offset / int'(BX_CYCLES)) %
        int'(ORBIT_BX) == 0;
  endfunction

  function automatic int next_boundary(input int after);
    int offset;
    offset = after - tim_base + 1;
    if (offset < ORBIT_CYCLES) offset = ORBIT_CYCLES;
    offset = ((offset + ORBIT_CYCLES - 1) / ORBIT_CYCLES) * ORBIT_CYCLES;
    return tim_base + offset;
  endfunction

  always @(posedge clk) begin
    int offset;
    int pick;
    event_t ev;
    #1;
    for (int b = 0; b < 2; b++) busy_before[b] = inflight[b] > 0;
    tim.slot_start = 1'b0;
    tim.orbit_pre = 1'b0;
    tim.marker_err = 1'b0;
    stat.event_done = 1'b0;
    stat.tag = '0;
    stat.causes = '0;
    boundary_now = 1'b0;
    if (rst_core) begin
      tim_on = 1'b0;
      events.delete();
      inflight[0] = 0;
      inflight[1] = 0;
    end
    tim.locked = tim_on && cycle >= tim_base;
    tim.running = tim_on && cycle >= tim_base + int'(SLOT_CYCLES);
    if (tim.locked) begin
      offset = cycle - tim_base;
      tim.slot_cycle = 7'(offset % int'(SLOT_CYCLES));
      tim.slot_start = offset >= int'(SLOT_CYCLES) && offset % int'(SLOT_CYCLES) == 0;
      tim.orbit_pre = is_boundary(offset + 1);
      boundary_now = is_boundary(offset);
      if (tim.slot_start) begin
        ev.bank = cfg.active_bank;
        ev.due = cycle + DONE_DELAY;
        events.push_back(ev);
        inflight[ev.bank]++;
        slots_seen++;
      end
    end
    // a held drain keeps only the events of the inactive bank
    pick = -1;
    if (!hold_all && cycle - last_done >= 2)
      for (int i = 0; i < events.size() && pick < 0; i++)
        if (events[i].due <= cycle && !(hold_done && events[i].bank != cfg.active_bank)) pick = i;
    if (pick >= 0) begin
      ev = events[pick];
      events.delete(pick);
      stat.event_done = 1'b1;
      stat.tag.bank = ev.bank;
      stat.tag.link_flags = done_flags ? 15'h0004 : '0;
      inflight[ev.bank]--;
      last_done = cycle;
    end
    for (int b = 0; b < 2; b++) if (inflight[b] > 0) last_busy[b] = cycle;
  end

  assign stat.id_learned = 1'b0;
  assign tim.slot_bx = '0;
  assign tim.slot_count = '0;
  assign tim.slot_bank = '0;
  assign tim.slot_epoch = '0;

  // Monitor of the live banks
  dpf_cfg_t previous_bank[2];
  logic previous_active;
  logic [EPOCH_W-1:0] previous_epoch;
  bit previous_reset = 1'b1;
  bit commit_open = 1'b0;
  bit flip_seen = 1'b0;
  int flip_at = 0;
  int copy_changes = 0;

  always @(negedge clk) begin
    if (!rst_core && !previous_reset) begin
      if (cfg.active_bank !== previous_active || cfg.epoch !== previous_epoch) begin
        if (!(tim.slot_start && boundary_now)) fail("active bank or epoch changed outside an orbit boundary");
        else if (!commit_open) fail("active bank or epoch changed with no commit open");
        else if (cfg.active_bank === previous_active || cfg.epoch !== previous_epoch + 8'd1)
          fail($sformatf("flip from bank %b epoch %0d to bank %b epoch %0d", previous_active, previous_epoch,
                         cfg.active_bank, cfg.epoch));
        flip_seen = 1'b1;
        flip_at = cycle;
      end
      for (int b = 0; b < 2; b++) begin
        if (cfg.bank[b] !== previous_bank[b]) begin
          if (b == int'(previous_active)) fail($sformatf("active bank %0d written", b));
          else if (!commit_open) fail($sformatf("bank %0d written with no commit open", b));
          // An event that starts in the cycle after the write does not count, because a copy that ends in S - 1
          // writes the bank that the event at S takes.
          else if (busy_before[b])
            fail($sformatf("bank %0d written while %0d of its events are in flight", b, inflight[b]));
          copy_changes++;
        end
      end
    end
    previous_bank[0] = cfg.bank[0];
    previous_bank[1] = cfg.bank[1];
    previous_active = cfg.active_bank;
    previous_epoch = cfg.epoch;
    previous_reset = rst_core;
  end

  // Expected APB response
  // A transfer is decoded in the first cycle of its access phase without rst_apb and completes in the next one unless
  // rst_apb is high there. The response flops may still hold a value in the first cycle of an APB reset.
  bit decoded_q = 1'b0;
  int responses = 0;

  always @(negedge clk) begin
    bit in_access;
    bit ready_want;
    in_access = psel === 1'b1 && penable === 1'b1;
    ready_want = in_access && decoded_q && rst_apb === 1'b0;
    if (pready !== ready_want)
      fail($sformatf("pready %b, expected %b (access %b, decoded before %b, rst_apb %b)", pready, ready_want, in_access,
                     decoded_q, rst_apb));
    else if (!ready_want && rst_apb === 1'b0 && (pslverr !== 1'b0 || prdata !== '0))
      fail($sformatf("pslverr %b prdata %08x outside a completion cycle", pslverr, prdata));
    else responses++;
    decoded_q = in_access && !ready_want && rst_apb === 1'b0;
  end

  // APB master
  logic [31:0] rdata;
  logic rerr;

  task automatic apb(input bit write, input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                     input logic [3:0] strb);
    @(posedge clk);
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'($urandom);
    pstrb = strb;
    pprot = 3'($urandom);
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(negedge clk);
    if (pready !== 1'b0) fail($sformatf("pready high in the first access cycle to %03x", addr));
    @(posedge clk);
    #1;
    @(negedge clk);
    if (pready !== 1'b1) fail($sformatf("pready low in the second access cycle to %03x", addr));
    rdata = prdata;
    rerr = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  // Transfer with the level of rst_apb and rst_core given for each access cycle (bit 0 first), held until pready.
  // Returns the access cycle of pready, counted from 0.
  task automatic apb_held(input bit write, input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                          input logic [7:0] apb_levels, input logic [7:0] core_levels, output int ready_at);
    ready_at = -1;
    @(posedge clk);
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'($urandom);
    pstrb = 4'hf;
    for (int i = 0; i < 16 && ready_at < 0; i++) begin
      @(posedge clk);
      #1;
      penable = 1'b1;
      rst_apb = i < 8 ? apb_levels[i] : 1'b0;
      rst_core = i < 8 ? core_levels[i] : 1'b0;
      @(negedge clk);
      if (pready === 1'b1) begin
        ready_at = i;
        rdata = prdata;
        rerr = pslverr;
      end
    end
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    rst_apb = 1'b0;
    rst_core = 1'b0;
  endtask

  // Access cycle of pready by the rule of the wait state
  function automatic int ready_cycle(input logic [7:0] apb_levels);
    bit decoded;
    bit in_reset;
    decoded = 1'b0;
    for (int i = 0; i < 16; i++) begin
      in_reset = i < 8 && apb_levels[i];
      if (decoded && !in_reset) return i;
      decoded = !in_reset;
    end
    return -1;
  endfunction

  function automatic void expect_held(input string what, input int ready_at, input logic [7:0] apb_levels,
                                      input bit err, input logic [31:0] data);
    if (ready_at != ready_cycle(apb_levels))
      fail($sformatf("%s: pready in access cycle %0d, expected %0d", what, ready_at, ready_cycle(apb_levels)));
    else if (rerr !== err || rdata !== data)
      fail($sformatf("%s: pslverr %b prdata %08x, expected %b %08x", what, rerr, rdata, err, data));
    else passed++;
  endfunction

  task automatic wr(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data, input bit err = 1'b0,
                    input logic [3:0] strb = 4'hf);
    apb(1'b1, addr, data, strb);
    if (rerr !== err) fail($sformatf("write %03x: expected pslverr %b, seen %b", addr, err, rerr));
    else passed++;
  endtask

  task automatic rd(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] want, input logic [31:0] mask = '1,
                    input bit err = 1'b0);
    apb(1'b0, addr, '0, 4'h0);
    if (rerr !== err) fail($sformatf("read %03x: expected pslverr %b, seen %b", addr, err, rerr));
    else if ((rdata & mask) !== (want & mask))
      fail($sformatf("read %03x: expected %08x mask %08x, seen %08x", addr, want, mask, rdata));
    else passed++;
  endtask

  task automatic idle(input int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // Reference state
  logic [31:0] m_shadow[CFG_WORDS];
  logic [31:0] m_live[CFG_WORDS];
  logic [31:0] m_expected_crc;
  logic [31:0] m_last_crc;
  bit m_bank;
  logic [7:0] m_epoch;
  bit m_rejected;
  int m_applied;
  int m_rejects;
  logic [3:0] m_irq;
  logic [3:0] m_mask;

  function automatic logic [31:0] status_word(input bit pending, input logic [1:0] phase);
    return {16'd0, m_epoch, rst_core, m_rejected, m_bank, phase, pending, 1'b0, tim.locked};
  endfunction

  task automatic check_quiet(input string where);
    $display("check %s at cycle %0d: bank %0d epoch %0d applied %0d rejected %0d", where, cycle, m_bank, m_epoch,
             m_applied, m_rejects);
    rd(REG_STATUS, status_word(1'b0, 2'd0));
    rd(REG_CNT_APPLIED, 32'(m_applied));
    rd(REG_CNT_REJECTED, 32'(m_rejects));
    rd(REG_IRQ_STATUS, {28'd0, m_irq}, 32'h3);
    rd(REG_IRQ_MASK, {28'd0, m_mask});
    rd(REG_EXPECTED_CRC, m_expected_crc);
    if (irq !== |(m_irq & m_mask & 4'h3)) fail($sformatf("irq %b, status %b mask %b", irq, m_irq, m_mask));
    if (cfg.active_bank !== m_bank || cfg.epoch !== m_epoch)
      fail($sformatf("cfg bank %b epoch %0d, expected %b %0d", cfg.active_bank, cfg.epoch, m_bank, m_epoch));
  endtask

  task automatic check_live(input bit full);
    for (int i = 0; i < CFG_WORDS; i++) begin
      if (dpf_cfg_read(cfg.bank[m_bank], CFG_ADDR_W'(i)) !== m_live[i])
        fail($sformatf("cfg.bank[%0d] word %0d decodes to %08x, expected %08x", m_bank, i,
                       dpf_cfg_read(cfg.bank[m_bank], CFG_ADDR_W'(i)), m_live[i]));
      if (full || i % 17 == 0) rd(LIVE_BASE + APB_ADDR_W'(4 * i), m_live[i]);
    end
  endtask

  task automatic check_shadow(input bit full);
    for (int i = 0; i < CFG_WORDS; i++) if (full || i % 13 == 0) rd(SHADOW_BASE + APB_ADDR_W'(4 * i), m_shadow[i]);
  endtask

  task automatic write_image(input int number);
    image_t img;
    write_t w;
    img = images[number];
    for (int i = img.first; i < img.first + img.count; i++) begin
      w = writes[i];
      wr(SHADOW_BASE + APB_ADDR_W'(4 * w.index), w.data, 1'b0, w.strb);
    end
    m_shadow = img.words;
    wr(REG_EXPECTED_CRC, img.expected);
    m_expected_crc = img.expected;
  endtask

  // Commit flow
  int commit_cycle;
  int phase3_at;
  logic [1:0] last_phase;

  task automatic start_commit(input int number);
    drain_end = -1;
    commit_open = 1'b1;
    flip_seen = 1'b0;
    phase3_at = -1;
    last_phase = 2'd1;
    wr(REG_CTRL, 32'h1);
    commit_cycle = cycle - 2;
  endtask

  // One STATUS poll while a commit is open, returns the phase (0 once it has ended)
  task automatic poll(output logic [1:0] phase, output bit pending);
    bit busy;
    busy = last_busy[!m_bank] >= cycle;
    apb(1'b0, REG_STATUS, '0, 4'h0);
    phase = rdata[ST_PHASE_LSB+:2];
    pending = rdata[ST_PENDING];
    if (rerr) fail("STATUS read with pslverr");
    if (pending) begin
      if (phase == 2'd0) fail("STATUS pending with phase idle");
      if (phase < last_phase) fail($sformatf("phase went back from %0d to %0d", last_phase, phase));
      if (busy && phase != 2'd1) fail($sformatf("phase %0d while events of bank %0d are in flight", phase, !m_bank));
      if (phase == 2'd3 && cycle - 2 < drain_zero() + COPY_CYCLES)
        fail($sformatf("orbit wait %0d cycles after the drain ended", cycle - 2 - drain_zero()));
      if (phase == 2'd3 && phase3_at < 0) phase3_at = cycle - 2;
      last_phase = phase;
      if (rdata[ST_EPOCH_LSB+:8] !== m_epoch || rdata[ST_ACTIVE_BANK] !== m_bank)
        fail($sformatf("STATUS %08x during commit, expected bank %b epoch %0d", rdata, m_bank, m_epoch));
      else passed++;
    end else if (phase != 2'd0) begin
      fail($sformatf("STATUS %08x: phase without pending", rdata));
    end
  endtask

  // The drain end is frozen at its first sight, because events started after the flip reuse that bank
  int drain_end = -1;

  always @(negedge clk)
    if (commit_open && drain_end < 0 && last_busy[!m_bank] < cycle) drain_end = cycle;

  function automatic int drain_zero();
    return drain_end < 0 ? cycle + 1 : (drain_end > commit_cycle ? drain_end : commit_cycle);
  endfunction

  task automatic finish_commit(input int number);
    logic [1:0] phase;
    bit pending;
    int end_seen;
    int earliest;
    int boundary;
    image_t img;
    img = images[number];
    end_seen = -1;
    for (int n = 0; n < 2000 && end_seen < 0; n++) begin
      poll(phase, pending);
      if (!pending) end_seen = cycle - 2;
      else idle(3);
    end
    if (end_seen < 0) begin
      fail("commit never ended");
      return;
    end

    // the copy cannot end before 256 cycles after the drain, and a finished copy applies at the next boundary
    earliest = drain_zero() + COPY_CYCLES;
    boundary = next_boundary(earliest - 1);
    if (phase3_at >= 0) boundary = next_boundary(phase3_at);
    if (img.good) begin
      if (!flip_seen) fail($sformatf("good commit %0d ended at %0d without a flip", number, end_seen));
      else if (flip_at != boundary && !(phase3_at < 0 && flip_at == next_boundary(boundary) &&
                                        boundary < earliest + COPY_SLACK))
        fail($sformatf("commit %0d flipped at %0d, expected the boundary at %0d (drain end %0d, orbit wait at %0d)",
                       number, flip_at, boundary, drain_zero(), phase3_at));
      else passed++;
      m_bank = !m_bank;
      m_epoch++;
      m_rejected = 1'b0;
      m_applied++;
      m_irq[IRQ_APPLIED] = 1'b1;
      m_live = img.words;
    end else begin
      if (flip_seen) fail($sformatf("bad commit %0d flipped at %0d", number, flip_at));
      else if (end_seen < boundary || end_seen > next_boundary(boundary) + END_SLACK) begin
        fail($sformatf("rejected commit %0d ended at %0d, boundary %0d", number, end_seen, boundary));
      end else passed++;
      m_rejected = 1'b1;
      m_rejects++;
      m_irq[IRQ_REJECTED] = 1'b1;
    end
    commit_open = 1'b0;
    m_last_crc = img.crc;
    idle(4);
    rd(REG_LAST_CRC, img.crc);
  endtask

  task automatic commit(input int number, input bit full);
    write_image(number);
    if (full) check_shadow(1'b1);
    start_commit(number);
    finish_commit(number);
    check_quiet($sformatf("commit %0d", number));
    check_live(full);
  endtask

  // Resets
  task automatic start_timing(input int delay);
    @(posedge clk);
    #1;
    tim_base = cycle + delay;
    tim_on = 1'b1;
  endtask

  task automatic after_core_reset();
    m_bank = 1'b0;
    m_epoch = '0;
    m_rejected = 1'b0;
    m_applied = 0;
    m_rejects = 0;
    m_irq = '0;
    m_live = default_words;
  endtask

  // Core reset in a commit phase, with APB requests while it is high and an access right after
  task automatic core_reset_in(input int number, input logic [1:0] target);
    logic [1:0] phase;
    bit pending;
    write_image(number);
    if (target == 2'd1) hold_done = 1'b1;
    start_commit(number);
    phase = 2'd1;
    for (int n = 0; n < 400 && phase != target; n++) poll(phase, pending);
    if (phase != target) fail($sformatf("phase %0d never reached before the core reset", target));
    @(posedge clk);
    #1;
    rst_core = 1'b1;
    commit_open = 1'b0;
    hold_done = 1'b0;
    idle(2);
    rd(REG_STATUS, 32'h80, 32'h80);
    wr(REG_CTRL, 32'h1, 1'b1);
    wr(REG_CTRL, 32'h2, 1'b1);
    rd(LIVE_BASE, 32'h0, 32'h0, 1'b1);
    rd(REG_CNT_EVENTS, 32'h0, 32'h0, 1'b1);
    rd(REG_SHADOW_KEEP, m_shadow[3]);
    // the access phase falls in the first cycle after the reset
    @(posedge clk);
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = SHADOW_BASE + 12'd8;
    @(posedge clk);
    #1;
    rst_core = 1'b0;
    penable = 1'b1;
    @(negedge clk);
    if (pready !== 1'b0) fail("pready in the first cycle after rst_core");
    @(posedge clk);
    #1;
    @(negedge clk);
    if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== m_shadow[2])
      fail($sformatf("access in the first cycle after rst_core: ready %b err %b data %08x, expected %08x", pready,
                     pslverr, prdata, m_shadow[2]));
    else passed++;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    after_core_reset();
    idle(4);
    for (int b = 0; b < 2; b++)
      for (int i = 0; i < CFG_WORDS; i++)
        if (dpf_cfg_read(cfg.bank[b], CFG_ADDR_W'(i)) !== default_words[i]) begin
          fail($sformatf("bank %0d word %0d not back to default after rst_core in phase %0d", b, i, target));
          break;
        end
    check_quiet($sformatf("rst_core in phase %0d", target));
    check_live(1'b0);
    check_shadow(1'b0);
    start_timing(30);
    idle(100);
  endtask

  // APB reset in a commit phase, the commit is dropped and nothing else changes
  task automatic apb_reset_in(input int number, input logic [1:0] target);
    logic [1:0] phase;
    bit pending;
    int boundary;
    write_image(number);
    if (target == 2'd1) hold_done = 1'b1;
    start_commit(number);
    phase = 2'd1;
    for (int n = 0; n < 400 && phase != target; n++) poll(phase, pending);
    if (phase != target) fail($sformatf("phase %0d never reached before the APB reset", target));
    @(posedge clk);
    #1;
    rst_apb = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    commit_open = 1'b0;
    // setup in the last reset cycle, access in the first cycle after it
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = REG_ID;
    @(posedge clk);
    #1;
    rst_apb = 1'b0;
    penable = 1'b1;
    @(negedge clk);
    if (pready !== 1'b0) fail("pready in the first cycle after rst_apb");
    @(posedge clk);
    #1;
    @(negedge clk);
    if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== BLOCK_ID)
      fail($sformatf("access in the first cycle after rst_apb: ready %b err %b data %08x", pready, pslverr,
                     prdata));
    else passed++;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    hold_done = 1'b0;
    m_shadow = default_words;
    m_expected_crc = '0;
    m_mask = '0;
    boundary = next_boundary(cycle + COPY_CYCLES + COPY_SLACK);
    // no flip may come from the dropped commit, which the bank monitor flags
    while (cycle < boundary + 10) idle(1);
    check_quiet($sformatf("rst_apb in phase %0d", target));
    check_live(1'b0);
    check_shadow(1'b1);
  endtask

  // Tests
  task automatic test_registers();
    rd(REG_ID, BLOCK_ID);
    rd(REG_BUILD0, {8'd4, 8'd12, 8'd16, 8'(N_TRK)});
    rd(REG_BUILD1, {4'd0, 12'(ORBIT_BX), 8'(N_OUT), 8'(N_REGIONS)});
    rd(REG_CTRL, 32'h0);
    rd(12'h01C, 32'h0, '1, 1'b1);
    rd(12'h3FC, 32'h0, '1, 1'b1);
    rd(12'hC00, 32'h0, '1, 1'b1);
    rd(12'h028, 32'h0, '1, 1'b1);
    wr(12'h01C, 32'hFFFF_FFFF, 1'b1);
    wr(REG_ID, 32'h0, 1'b1);
    wr(REG_STATUS, 32'hFFFF_FFFF, 1'b1);
    wr(REG_LAST_CRC, 32'h1234_5678, 1'b1);
    wr(REG_CNT_EVENTS, 32'h0, 1'b1);
    wr(LIVE_BASE + 12'd4, 32'h0, 1'b1);
    wr(LIVE_BASE + 12'd1020, 32'hFFFF_FFFF, 1'b1);
    rd(REG_ID, BLOCK_ID);
    check_live(1'b1);
    check_shadow(1'b1);
  endtask

  task automatic test_strobes();
    for (int i = 0; i < strobe_index.size(); i++) begin
      wr(SHADOW_BASE + APB_ADDR_W'(4 * strobe_index[i]), strobe_data[i], 1'b0, strobe_strb[i]);
      m_shadow[strobe_index[i]] = strobe_expect[i];
      rd(SHADOW_BASE + APB_ADDR_W'(4 * strobe_index[i]), strobe_expect[i]);
    end
    wr(REG_EXPECTED_CRC, 32'h1122_3344);
    wr(REG_EXPECTED_CRC, 32'hAABB_CCDD, 1'b0, 4'b0101);
    rd(REG_EXPECTED_CRC, 32'h11BB_33DD);
    wr(REG_EXPECTED_CRC, 32'h0, 1'b0, 4'b0000);
    rd(REG_EXPECTED_CRC, 32'h11BB_33DD);
    m_expected_crc = 32'h11BB_33DD;
    wr(REG_IRQ_MASK, 32'hF, 1'b0, 4'b1110);
    rd(REG_IRQ_MASK, 32'h0);
    // COMMIT without strobe 0 does nothing
    wr(REG_CTRL, 32'h1, 1'b0, 4'b1110);
    idle(4);
    rd(REG_STATUS, 32'h0, 32'h1C);
  endtask

  task automatic test_pending_requests(input int number);
    logic [1:0] phase;
    bit pending;
    write_image(number);
    start_commit(number);
    poll(phase, pending);
    wr(REG_CTRL, 32'h1, 1'b1);
    wr(SHADOW_BASE + 12'd4, ~m_shadow[1], 1'b1);
    rd(SHADOW_BASE + 12'd4, m_shadow[1]);
    wr(REG_EXPECTED_CRC, ~m_expected_crc, 1'b1);
    rd(REG_EXPECTED_CRC, m_expected_crc);
    // a rejected COMMIT together with CLEAR_COUNTERS does neither
    wr(REG_CTRL, 32'h3, 1'b1);
    rd(REG_CNT_APPLIED, 32'(m_applied));
    wr(REG_IRQ_MASK, 32'h3);
    m_mask = 4'h3;
    finish_commit(number);
    check_quiet("requests while pending");
    check_live(1'b1);
  endtask

  task automatic test_drain(input int number);
    logic [1:0] phase;
    bit pending;
    int held_from;
    // events of the inactive bank are kept in flight, so the copy must wait
    write_image(number);
    copy_changes = 0;
    start_commit(number);
    held_from = cycle;
    while (cycle < held_from + 700) begin
      poll(phase, pending);
      if (phase != 2'd1) fail($sformatf("phase %0d while the drain is held", phase));
      idle(20);
    end
    if (inflight[!m_bank] == 0) fail("drain test has no events of the inactive bank in flight");
    if (copy_changes != 0) fail("inactive bank changed during the drain");
    hold_done = 1'b0;
    finish_commit(number);
    check_quiet("drain");
    check_live(1'b1);
  endtask

  task automatic test_clear();
    int seen;
    rd(REG_CNT_APPLIED, 32'(m_applied));
    hold_all = 1'b1;
    idle(4);
    wr(REG_CTRL, 32'h2);
    m_applied = 0;
    m_rejects = 0;
    idle(2);
    rd(REG_CNT_APPLIED, 32'h0);
    rd(REG_CNT_REJECTED, 32'h0);
    rd(REG_CNT_EVENTS, 32'h0);
    // let exactly one event finish
    seen = last_done;
    hold_all = 1'b0;
    while (last_done == seen) idle(1);
    hold_all = 1'b1;
    idle(4);
    rd(REG_CNT_EVENTS, 32'h1);
    hold_all = 1'b0;
  endtask

  // Resets in the decode and the completion cycle of a transfer
  task automatic test_wait_resets();
    int ready_at;
    logic [31:0] value;

    // rst_apb in the decode cycle holds the write until after the reset
    value = 32'h5A5A_0001;
    apb_held(1'b1, REG_EXPECTED_CRC, value, 8'b0000_0001, 8'h00, ready_at);
    expect_held("EXPECTED_CRC write, rst_apb in its decode cycle", ready_at, 8'b0000_0001, 1'b0, 32'h0);
    m_shadow = default_words;
    m_expected_crc = value;
    m_mask = '0;
    rd(REG_EXPECTED_CRC, value);

    // rst_apb in the completion cycle, the read is decoded again after it and sees the cleared register
    apb_held(1'b0, REG_EXPECTED_CRC, '0, 8'b0000_0110, 8'h00, ready_at);
    expect_held("EXPECTED_CRC read, rst_apb in its completion cycle", ready_at, 8'b0000_0110, 1'b0, 32'h0);
    m_expected_crc = '0;

    // rst_apb in the completion cycle of a write, which takes effect again after the reset
    apb_held(1'b1, REG_IRQ_MASK, 32'h3, 8'b0000_0010, 8'h00, ready_at);
    expect_held("IRQ_MASK write, rst_apb in its completion cycle", ready_at, 8'b0000_0010, 1'b0, 32'h0);
    m_mask = 4'h3;
    rd(REG_IRQ_MASK, 32'h3);
    rd(REG_EXPECTED_CRC, 32'h0);

    // rst_core from the completion cycle leaves the response decided before it
    apb_held(1'b0, LIVE_BASE + 12'd4, '0, 8'h00, 8'b0000_0110, ready_at);
    expect_held("LIVE read, rst_core from its completion cycle", ready_at, 8'h00, 1'b0, m_live[1]);
    after_core_reset();

    // rst_core in the decode cycle gives the core-domain error
    apb_held(1'b0, LIVE_BASE + 12'd4, '0, 8'h00, 8'b0000_0001, ready_at);
    expect_held("LIVE read, rst_core in its decode cycle", ready_at, 8'h00, 1'b1, 32'h0);
    apb_held(1'b0, REG_CNT_APPLIED, '0, 8'h00, 8'b0000_0001, ready_at);
    expect_held("CNT_APPLIED read, rst_core in its decode cycle", ready_at, 8'h00, 1'b1, 32'h0);

    start_timing(30);
    idle(100);
    check_quiet("resets in the wait state");
    check_live(1'b0);
    check_shadow(1'b0);
  endtask

  // IRQ_STATUS W1C, with the clear swept across the cycle the link error bit is set
  task automatic test_irq();
    int done_cycle;
    bit result[int];
    wr(REG_IRQ_MASK, 32'h1);
    m_mask = 4'h1;
    idle(2);
    if (irq !== m_irq[0]) fail($sformatf("irq %b with mask 1 and status %b", irq, m_irq));
    wr(REG_IRQ_STATUS, 32'h0);
    rd(REG_IRQ_STATUS, {28'd0, m_irq}, 32'h3);
    wr(REG_IRQ_STATUS, 32'h3);
    m_irq[1:0] = 2'b00;
    rd(REG_IRQ_STATUS, 32'h0, 32'h3);
    idle(2);
    if (irq !== 1'b0) fail("irq high after W1C");
    wr(REG_IRQ_MASK, 32'h4);
    m_mask = 4'h4;
    for (int d = -2; d <= 4; d++) begin
      done_flags = 1'b1;
      wr(REG_IRQ_STATUS, 32'h4);
      // wait for the next done pulse, then clear d cycles from it
      while (!(events.size() > 0 && events[0].due == cycle + 12)) idle(1);
      done_cycle = cycle + 12;
      while (cycle < done_cycle + d - 2) idle(1);
      apb(1'b1, REG_IRQ_STATUS, 32'h4, 4'hf);
      idle(3);
      if (last_done != done_cycle) fail($sformatf("done pulse expected in %0d, seen in %0d", done_cycle, last_done));
      done_flags = 1'b0;
      apb(1'b0, REG_IRQ_STATUS, '0, 4'h0);
      result[d] = rdata[IRQ_LINK];
      idle(3);
      if (irq !== rdata[IRQ_LINK]) fail("irq pin differs from IRQ_STATUS link bit with mask 4");
    end
    $display("irq clear sweep (clear access minus event_done cycle: bit): %0d:%b %0d:%b %0d:%b %0d:%b %0d:%b %0d:%b %0d:%b",
             -2, result[-2], -1, result[-1], 0, result[0], 1, result[1], 2, result[2], 3, result[3], 4, result[4]);
    for (int d = -2; d <= 0; d++) if (!result[d]) fail($sformatf("link bit lost when cleared %0d cycles from its event", d));
    for (int d = 3; d <= 4; d++) if (result[d]) fail($sformatf("link bit kept when cleared %0d cycles after its event", d));
    for (int d = -1; d <= 4; d++) if (result[d] && !result[d-1]) fail("clear sweep is not monotonic");
    wr(REG_IRQ_STATUS, 32'hF);
    m_irq = '0;
    wr(REG_IRQ_MASK, 32'h3);
    m_mask = 4'h3;
  endtask

  initial begin
    string path;
    int number;
    if (!$value$plusargs("data=%s", path)) $fatal(1, "missing +data=FILE");
    load(path);
    if (images.size() < 16) $fatal(1, "data file has %0d images", images.size());
    m_shadow = default_words;
    m_expected_crc = '0;
    m_mask = '0;
    after_core_reset();
    tim.locked = 1'b0;
    tim.running = 1'b0;
    tim.slot_start = 1'b0;
    tim.orbit_pre = 1'b0;
    tim.marker_err = 1'b0;
    tim.slot_cycle = '0;
    stat.event_done = 1'b0;
    stat.tag = '0;
    stat.causes = '0;
    idle(6);
    @(posedge clk);
    #1;
    rst_core = 1'b0;
    rst_apb = 1'b0;
    start_timing(40);
    idle(200);

    test_registers();
    test_strobes();
    check_quiet("after reset");
    commit(0, 1'b1);
    commit(1, 1'b1);
    // a held flip leaves events of the old bank in flight for the next commit
    hold_done = 1'b1;
    commit(2, 1'b0);
    test_drain(4);
    test_pending_requests(6);
    commit(3, 1'b1);
    test_irq();
    test_clear();
    test_wait_resets();
    hold_done = 1'b1;
    commit(8, 1'b0);
    core_reset_in(5, 2'd1);
    core_reset_in(7, 2'd2);
    core_reset_in(9, 2'd3);
    hold_done = 1'b1;
    commit(14, 1'b0);
    apb_reset_in(11, 2'd1);
    apb_reset_in(13, 2'd2);
    apb_reset_in(15, 2'd3);
    wr(REG_IRQ_MASK, 32'h3);
    m_mask = 4'h3;
    commit(10, 1'b1);
    commit(12, 1'b1);

    for (number = 16; number < images.size(); number++) commit(number, number % 10 == 0);
    $display("%0d passed, %0d failed, %0d cycles of the APB response checked", passed, failed, responses);
    if (responses == 0) fail("no APB response checked");
    if (failed != 0) $fatal(1, "tb_commit failed");
    $finish;
  end

  initial begin
    #100ms;
    $fatal(1, "tb_commit timed out");
  end

endmodule
