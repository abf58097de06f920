// Chain testbench: calorimeter trigger and track finder into Dahlia-PF
module chain_tb_top
  import dpf_tb_pkg::file_fatal;
  import dpf_tb_pkg::finish_run;
  import dpf_tb_pkg::watchdog;
  import dpf_tb_pkg::out_offset;
  import dpf_tb_pkg::parse_dec;
  import dpf_tb_pkg::split;
  import dpf_tb_pkg::is_content;
  import dpf_tb_pkg::SLOT_CYCLES;
  import dpf_tb_pkg::DEADLINE;
#(
    parameter int unsigned N_QPT = 16,
    parameter int unsigned N_PHI = 32,
    parameter int unsigned N_STUBS = 64,
    parameter int unsigned N_ETA = 32,
    parameter int unsigned N_CORE = 8,
    parameter int unsigned N_JETS = 12,
    parameter int unsigned OUT_DELAY = 199,
    parameter int unsigned N_REGIONS = 6,
    parameter int unsigned N_TRK = 24,
    parameter int unsigned ORBIT_BX = 72
);

  // Both block packages use the same names, so neither is imported whole
  localparam int TF_LINKS = tf_tb_pkg::N_LINKS;
  localparam int TF_OUT = tf_tb_pkg::N_OUT;
  localparam int TF_ADDR_W = tf_tb_pkg::ADDR_W;
  localparam int TF_STATUS_W = tf_tb_pkg::STATUS_W;
  localparam int CALO_LINKS = calo_tb_pkg::N_LINKS;
  localparam int CALO_OUT = calo_tb_pkg::N_OUT;
  localparam int CALO_ADDR_W = calo_tb_pkg::ADDR_W;
  localparam int CALO_STATUS_W = calo_tb_pkg::STATUS_W;
  localparam int DPF_LINKS = 5;
  localparam int DPF_ADDR_W = 12;

  // Dahlia-PF links
  localparam int LINK_HAD = 2;
  localparam int LINK_MU = 4;

  localparam int RES_ENTRIES = 64;
  localparam int CT_PHOTON = 4;
  localparam int CT_NEUTRAL = 5;

  logic clk;
  int cycle;

  // Track finder
  logic tf_rst_core;
  logic tf_rst_apb;
  logic tf_bx_marker;
  logic tf_orbit_marker;
  logic [TF_LINKS-1:0] stub_valid;
  logic [TF_LINKS-1:0] stub_eoe;
  logic [TF_LINKS-1:0][63:0] stub_data;
  logic [TF_OUT-1:0] tf_out_valid;
  logic [TF_OUT-1:0] tf_out_eoe;
  logic [TF_OUT-1:0][63:0] tf_out_data;
  logic tf_status_valid;
  logic [TF_STATUS_W-1:0] tf_status;
  logic tf_psel;
  logic tf_penable;
  logic tf_pwrite;
  logic [TF_ADDR_W-1:0] tf_paddr;
  logic [31:0] tf_pwdata;
  logic [3:0] tf_pstrb;
  logic [2:0] tf_pprot;
  logic [31:0] tf_prdata;
  logic tf_pready;
  logic tf_pslverr;
  logic tf_irq;

  // Calorimeter trigger
  logic calo_rst_core;
  logic calo_rst_apb;
  logic calo_bx_marker;
  logic calo_orbit_marker;
  logic [CALO_LINKS-1:0] tower_valid;
  logic [CALO_LINKS-1:0] tower_eoe;
  logic [CALO_LINKS-1:0][63:0] tower_data;
  logic [CALO_OUT-1:0] calo_out_valid;
  logic [CALO_OUT-1:0] calo_out_eoe;
  logic [CALO_OUT-1:0][63:0] calo_out_data;
  logic calo_status_valid;
  logic [CALO_STATUS_W-1:0] calo_status;
  logic calo_psel;
  logic calo_penable;
  logic calo_pwrite;
  logic [CALO_ADDR_W-1:0] calo_paddr;
  logic [31:0] calo_pwdata;
  logic [3:0] calo_pstrb;
  logic [2:0] calo_pprot;
  logic [31:0] calo_prdata;
  logic calo_pready;
  logic calo_pslverr;
  logic calo_irq;

  // Dahlia-PF
  logic dpf_rst_core;
  logic dpf_rst_apb;
  logic dpf_bx_marker;
  logic dpf_orbit_marker;
  logic [DPF_LINKS-1:0] played_valid;
  logic [DPF_LINKS-1:0] played_eoe;
  logic [DPF_LINKS-1:0][63:0] played_data;
  logic [DPF_LINKS-1:0] dpf_link_valid;
  logic [DPF_LINKS-1:0] dpf_link_eoe;
  logic [DPF_LINKS-1:0][63:0] dpf_link_data;
  logic dpf_out_valid;
  logic dpf_out_first;
  logic dpf_out_last;
  logic [63:0] dpf_out_data;
  logic dpf_psel;
  logic dpf_penable;
  logic dpf_pwrite;
  logic [DPF_ADDR_W-1:0] dpf_paddr;
  logic [31:0] dpf_pwdata;
  logic [3:0] dpf_pstrb;
  logic [2:0] dpf_pprot;
  logic [31:0] dpf_prdata;
  logic dpf_pready;
  logic dpf_pslverr;
  logic dpf_irq;

  int frame_count;
  logic [65:0][63:0] frame_words;
  int frame_first_cycle;
  int frame_last_cycle;

  string path[7];
  bit tracks_played = 1'b0;
  int end_cycle = -1;
  int errors = 0;
  int handled = 0;

  // Input objects per Dahlia-PF slot start, counted at its links
  int dpf_lock = -1;
  int objects_of_slot[int];
  int objects_of_link[DPF_LINKS];
  int most_of_link[DPF_LINKS];
  int slot_link_objects[DPF_LINKS];
  int counting_slot = -1;
  int chain_frames = 0;
  int chain_objects = 0;

  // Particle test: expected candidate per slot start and the linker's thresholds
  typedef struct {
    string name;
    int ctype;
    int pt;
    int line;
  } particle_t;

  particle_t particles[int];
  int res_had[RES_ENTRIES];
  int res_em[RES_ENTRIES];
  bit have_res_had = 1'b0;
  bit have_res_em = 1'b0;
  int particles_checked = 0;
  int particles_seen[int];
  int extra_neutrals = 0;

  dpf_tb_clock u_clock (
      .clk(clk),
      .cycle(cycle)
  );

  // Designs
  dpf_tf_top #(
      .N_QPT(N_QPT),
      .N_PHI(N_PHI),
      .N_STUBS(N_STUBS),
      .ORBIT_BX(ORBIT_BX)
  ) u_tf (
      .clk(clk),
      .rst_core(tf_rst_core),
      .rst_apb(tf_rst_apb),
      .bx_marker(tf_bx_marker),
      .orbit_marker(tf_orbit_marker),
      .link_valid(stub_valid),
      .link_eoe(stub_eoe),
      .link_data(stub_data),
      .out_valid(tf_out_valid),
      .out_eoe(tf_out_eoe),
      .out_data(tf_out_data),
      .status_valid(tf_status_valid),
      .status(tf_status),
      .psel(tf_psel),
      .penable(tf_penable),
      .pwrite(tf_pwrite),
      .paddr(tf_paddr),
      .pwdata(tf_pwdata),
      .pstrb(tf_pstrb),
      .pprot(tf_pprot),
      .prdata(tf_prdata),
      .pready(tf_pready),
      .pslverr(tf_pslverr),
      .irq(tf_irq)
  );

  dpf_calo_top #(
      .N_ETA(N_ETA),
      .N_CORE(N_CORE),
      .N_JETS(N_JETS),
      .OUT_DELAY(OUT_DELAY),
      .ORBIT_BX(ORBIT_BX)
  ) u_calo (
      .clk(clk),
      .rst_core(calo_rst_core),
      .rst_apb(calo_rst_apb),
      .bx_marker(calo_bx_marker),
      .orbit_marker(calo_orbit_marker),
      .link_valid(tower_valid),
      .link_eoe(tower_eoe),
      .link_data(tower_data),
      .out_valid(calo_out_valid),
      .out_eoe(calo_out_eoe),
      .out_data(calo_out_data),
      .status_valid(calo_status_valid),
      .status(calo_status),
      .psel(calo_psel),
      .penable(calo_penable),
      .pwrite(calo_pwrite),
      .paddr(calo_paddr),
      .pwdata(calo_pwdata),
      .pstrb(calo_pstrb),
      .pprot(calo_pprot),
      .prdata(calo_prdata),
      .pready(calo_pready),
      .pslverr(calo_pslverr),
      .irq(calo_irq)
  );

  // The particle test plays the tracks itself, and the jet link goes nowhere
  assign dpf_link_valid = {played_valid[LINK_MU], calo_out_valid[calo_tb_pkg::LINK_EM],
                           calo_out_valid[calo_tb_pkg::LINK_HAD], tracks_played ? played_valid[1:0] : tf_out_valid};
  assign dpf_link_eoe = {played_eoe[LINK_MU], calo_out_eoe[calo_tb_pkg::LINK_EM], calo_out_eoe[calo_tb_pkg::LINK_HAD],
                         tracks_played ? played_eoe[1:0] : tf_out_eoe};
  assign dpf_link_data = {played_data[LINK_MU], calo_out_data[calo_tb_pkg::LINK_EM],
                          calo_out_data[calo_tb_pkg::LINK_HAD], tracks_played ? played_data[1:0] : tf_out_data};

  dpf_top #(
      .N_REGIONS(N_REGIONS),
      .N_TRK(N_TRK),
      .ORBIT_BX(ORBIT_BX)
  ) u_dpf (
      .clk(clk),
      .rst_core(dpf_rst_core),
      .rst_apb(dpf_rst_apb),
      .bx_marker(dpf_bx_marker),
      .orbit_marker(dpf_orbit_marker),
      .link_valid(dpf_link_valid),
      .link_eoe(dpf_link_eoe),
      .link_data(dpf_link_data),
      .out_valid(dpf_out_valid),
      .out_first(dpf_out_first),
      .out_last(dpf_out_last),
      .out_data(dpf_out_data),
      .psel(dpf_psel),
      .penable(dpf_penable),
      .pwrite(dpf_pwrite),
      .paddr(dpf_paddr),
      .pwdata(dpf_pwdata),
      .pstrb(dpf_pstrb),
      .pprot(dpf_pprot),
      .prdata(dpf_prdata),
      .pready(dpf_pready),
      .pslverr(dpf_pslverr),
      .irq(dpf_irq)
  );

  // Stimulus
  dpf_player #(
      .N_LINKS(TF_LINKS),
      .ADDR_W(TF_ADDR_W),
      .ORBIT_BX(ORBIT_BX),
      .APB_LINE_OFFSET(0)
  ) u_tf_player (
      .clk(clk),
      .cycle(cycle),
      .rst_core(tf_rst_core),
      .rst_apb(tf_rst_apb),
      .bx_marker(tf_bx_marker),
      .orbit_marker(tf_orbit_marker),
      .link_valid(stub_valid),
      .link_eoe(stub_eoe),
      .link_data(stub_data),
      .psel(tf_psel),
      .penable(tf_penable),
      .pwrite(tf_pwrite),
      .paddr(tf_paddr),
      .pwdata(tf_pwdata),
      .pstrb(tf_pstrb),
      .pprot(tf_pprot),
      .prdata(tf_prdata),
      .pready(tf_pready),
      .pslverr(tf_pslverr)
  );

  dpf_player #(
      .N_LINKS(CALO_LINKS),
      .ADDR_W(CALO_ADDR_W),
      .ORBIT_BX(ORBIT_BX),
      .APB_LINE_OFFSET(0)
  ) u_calo_player (
      .clk(clk),
      .cycle(cycle),
      .rst_core(calo_rst_core),
      .rst_apb(calo_rst_apb),
      .bx_marker(calo_bx_marker),
      .orbit_marker(calo_orbit_marker),
      .link_valid(tower_valid),
      .link_eoe(tower_eoe),
      .link_data(tower_data),
      .psel(calo_psel),
      .penable(calo_penable),
      .pwrite(calo_pwrite),
      .paddr(calo_paddr),
      .pwdata(calo_pwdata),
      .pstrb(calo_pstrb),
      .pprot(calo_pprot),
      .prdata(calo_prdata),
      .pready(calo_pready),
      .pslverr(calo_pslverr)
  );

  dpf_player #(
      .N_LINKS(DPF_LINKS),
      .ADDR_W(DPF_ADDR_W),
      .ORBIT_BX(ORBIT_BX),
      .APB_LINE_OFFSET(1)
  ) u_dpf_player (
      .clk(clk),
      .cycle(cycle),
      .rst_core(dpf_rst_core),
      .rst_apb(dpf_rst_apb),
      .bx_marker(dpf_bx_marker),
      .orbit_marker(dpf_orbit_marker),
      .link_valid(played_valid),
      .link_eoe(played_eoe),
      .link_data(played_data),
      .psel(dpf_psel),
      .penable(dpf_penable),
      .pwrite(dpf_pwrite),
      .paddr(dpf_paddr),
      .pwdata(dpf_pwdata),
      .pstrb(dpf_pstrb),
      .pprot(dpf_pprot),
      .prdata(dpf_prdata),
      .pready(dpf_pready),
      .pslverr(dpf_pslverr)
  );

  // Checking of each block
  tf_monitor u_tf_monitor (
      .clk(clk),
      .cycle(cycle),
      .rst_core(tf_rst_core),
      .out_valid(tf_out_valid),
      .out_eoe(tf_out_eoe),
      .out_data(tf_out_data),
      .status_valid(tf_status_valid),
      .status(tf_status),
      .irq(tf_irq)
  );

  tf_scoreboard u_tf_scoreboard (
      .clk(clk),
      .cycle(cycle),
      .rst_core(tf_rst_core),
      .out_valid(tf_out_valid),
      .out_eoe(tf_out_eoe),
      .out_data(tf_out_data),
      .status_valid(tf_status_valid),
      .status(tf_status),
      .irq(tf_irq)
  );

  calo_monitor #(
      .N_ETA(N_ETA),
      .N_CORE(N_CORE),
      .N_JETS(N_JETS)
  ) u_calo_monitor (
      .clk(clk),
      .cycle(cycle),
      .rst_core(calo_rst_core),
      .out_valid(calo_out_valid),
      .out_eoe(calo_out_eoe),
      .out_data(calo_out_data),
      .status_valid(calo_status_valid),
      .status(calo_status),
      .irq(calo_irq)
  );

  calo_scoreboard #(
      .OUT_DELAY(OUT_DELAY)
  ) u_calo_scoreboard (
      .clk(clk),
      .cycle(cycle),
      .rst_core(calo_rst_core),
      .out_valid(calo_out_valid),
      .out_eoe(calo_out_eoe),
      .out_data(calo_out_data),
      .status_valid(calo_status_valid),
      .status(calo_status),
      .irq(calo_irq)
  );

  dpf_out_monitor u_dpf_monitor (
      .clk(clk),
      .cycle(cycle),
      .rst_core(dpf_rst_core),
      .rst_apb(dpf_rst_apb),
      .out_valid(dpf_out_valid),
      .out_first(dpf_out_first),
      .out_last(dpf_out_last),
      .out_data(dpf_out_data),
      .irq(dpf_irq),
      .pready(dpf_pready),
      .frame_count(frame_count),
      .frame_words(frame_words),
      .frame_first_cycle(frame_first_cycle),
      .frame_last_cycle(frame_last_cycle)
  );

  dpf_scoreboard u_dpf_scoreboard (
      .clk(clk),
      .cycle(cycle),
      .rst_core(dpf_rst_core),
      .frame_count(frame_count),
      .frame_words(frame_words),
      .frame_first_cycle(frame_first_cycle),
      .frame_last_cycle(frame_last_cycle),
      .irq(dpf_irq)
  );

  function automatic void report(input string text);
    errors++;
    if (errors <= 50) $display("ERROR cycle %0d: chain: %s", cycle, text);
    if (errors == 50) $display("chain: later errors are counted but not printed");
  endfunction

  // Particle file
  function automatic string parse_res(input string tokens[$], ref int entries[RES_ENTRIES]);
    longint value;
    if (tokens.size() != RES_ENTRIES + 2) return $sformatf("R line needs %0d entries", RES_ENTRIES);
    for (int i = 0; i < RES_ENTRIES; i++) begin
      if (!parse_dec(tokens[i+2], value) || value < 0 || value > 65535) return $sformatf("bad entry %0d", i);
      entries[i] = int'(value);
    end
    return "";
  endfunction

  function automatic string parse_particle(input string tokens[$], input int line);
    longint number[3];
    particle_t entry;
    if (tokens[0] == "R") begin
      if (tokens.size() < 2) return "R needs a table name";
      if (tokens[1] == "HAD") begin
        have_res_had = 1'b1;
        return parse_res(tokens, res_had);
      end
      if (tokens[1] == "EM") begin
        have_res_em = 1'b1;
        return parse_res(tokens, res_em);
      end
      return $sformatf("unknown table '%s'", tokens[1]);
    end
    if (tokens[0] != "X") return $sformatf("unknown record '%s'", tokens[0]);
    if (tokens.size() != 5 || !parse_dec(tokens[1], number[0]) || !parse_dec(tokens[3], number[1]) ||
        !parse_dec(tokens[4], number[2]))
      return "X needs slot start, name, type and pT";
    if (!(number[1] inside {[1 : 5]}) || number[2] < 1 || number[2] > 65535)
      return "X type must be 1 to 5 and pT 1 to 65535";
    if (particles.exists(int'(number[0]))) return $sformatf("two X lines for S %0d", number[0]);
    entry.name = tokens[2];
    entry.ctype = int'(number[1]);
    entry.pt = int'(number[2]);
    entry.line = line;
    particles[int'(number[0])] = entry;
    return "";
  endfunction

  function automatic void load_particles(input string file_path);
    int fd;
    int line;
    string text;
    string tokens[$];
    string error_text;
    fd = $fopen(file_path, "r");
    if (fd == 0) file_fatal(file_path, 0, "cannot open");
    line = 0;
    while ($fgets(text, fd) > 0) begin
      line++;
      if (!is_content(text)) continue;
      split(text, tokens);
      error_text = parse_particle(tokens, line);
      if (error_text != "") file_fatal(file_path, line, error_text);
    end
    $fclose(fd);
    if (!have_res_had || !have_res_em) file_fatal(file_path, line, "both R lines are required");
    if (particles.num() == 0) file_fatal(file_path, line, "no X line");
  endfunction

  // The words that Dahlia-PF's model was given must be the ones the blocks send
  function automatic void check_block_links();
    for (int k = tracks_played ? LINK_HAD : 0; k < LINK_MU; k++) begin
      if (dpf_link_valid[k] !== played_valid[k] || (played_valid[k] &&
          (dpf_link_data[k] !== played_data[k] || dpf_link_eoe[k] !== played_eoe[k])))
        report($sformatf("Dahlia-PF link %0d: valid %b eoe %b %016h, Dahlia-PF's model was given valid %b eoe %b %016h",
                         k, dpf_link_valid[k], dpf_link_eoe[k], dpf_link_data[k], played_valid[k], played_eoe[k],
                         played_data[k]));
    end
  endfunction

  // Object words at Dahlia-PF's inputs, by the slot whose span holds them
  function automatic void count_objects();
    int slot_start;
    if (dpf_rst_core === 1'b1) begin
      dpf_lock = -1;
      return;
    end
    if (dpf_lock < 0) begin
      if (dpf_orbit_marker === 1'b1) dpf_lock = cycle;
      return;
    end
    slot_start = dpf_lock + SLOT_CYCLES * ((cycle - dpf_lock) / SLOT_CYCLES);
    if (slot_start != counting_slot) begin
      for (int l = 0; l < DPF_LINKS; l++) begin
        if (slot_link_objects[l] > most_of_link[l]) most_of_link[l] = slot_link_objects[l];
        slot_link_objects[l] = 0;
      end
      counting_slot = slot_start;
    end
    for (int l = 0; l < DPF_LINKS; l++) begin
      if (dpf_link_valid[l] === 1'b1 && dpf_link_data[l][63:60] == 4'd0) begin
        objects_of_slot[slot_start] = (objects_of_slot.exists(slot_start) ? objects_of_slot[slot_start] : 0) + 1;
        objects_of_link[l]++;
        slot_link_objects[l]++;
      end
    end
  endfunction

  function automatic int leading_one(input int value);
    for (int bit_index = 15; bit_index > 0; bit_index--) if (value[bit_index]) return bit_index;
    return 0;
  endfunction

  function automatic int linker_threshold(input int ctype, input int pt, input int eta);
    int eta_bin;
    eta_bin = (eta < 0 ? -eta : eta) >> 7;
    if (eta_bin > 3) eta_bin = 3;
    return ctype == CT_PHOTON ? res_em[16*eta_bin+leading_one(pt)] : res_had[16*eta_bin+leading_one(pt)];
  endfunction

  // Exactly the expected candidate of the particle's own type, no other charged one, and no other neutral above
  // the threshold that the linker would apply to it
  function automatic void check_particle(input int slot_start);
    particle_t expected;
    int own;
    int own_pt;
    int ctype;
    int pt;
    int eta;
    if (!particles.exists(slot_start)) return;
    expected = particles[slot_start];
    particles_seen[slot_start] = 1;
    own = 0;
    own_pt = -1;
    for (int i = 0; i < 64; i++) begin
      ctype = int'(frame_words[i][48:46]);
      pt = int'(frame_words[i][15:0]);
      eta = int'(signed'(frame_words[i][25:16]));
      if (ctype == 0) continue;
      if (ctype == expected.ctype) begin
        own++;
        own_pt = pt;
      end else if (ctype != CT_PHOTON && ctype != CT_NEUTRAL) begin
        report($sformatf("%s of S %0d (line %0d): extra candidate of type %0d, pT %0d", expected.name, slot_start,
                         expected.line, ctype, pt));
      end else if (pt > linker_threshold(ctype, pt, eta)) begin
        report($sformatf("%s of S %0d (line %0d): extra neutral of type %0d, pT %0d above the linker's threshold %0d",
                         expected.name, slot_start, expected.line, ctype, pt, linker_threshold(ctype, pt, eta)));
      end else begin
        extra_neutrals++;
      end
    end
    if (own != 1 || own_pt != expected.pt)
      report($sformatf("%s of S %0d (line %0d): %0d candidates of type %0d (pT %0d), expected one with pT %0d",
                       expected.name, slot_start, expected.line, own, expected.ctype, own_pt, expected.pt));
    else particles_checked++;
  endfunction

  // No flag on any link, and every input object in the balance
  function automatic void check_dpf_frame();
    int slot_start;
    int represented;
    int lost;
    int sent;
    slot_start = frame_last_cycle - DEADLINE - out_offset(N_REGIONS);
    chain_frames++;
    if (frame_words[64][50:36] != 15'd0)
      report($sformatf("Dahlia-PF frame of S %0d: link flags %015b", slot_start, frame_words[64][50:36]));
    represented = 0;
    for (int i = 0; i < 64; i++) represented += int'(frame_words[i][54:53]);
    lost = int'(frame_words[64][61:52]);
    sent = objects_of_slot.exists(slot_start) ? objects_of_slot[slot_start] : 0;
    chain_objects += sent;
    if (represented + lost != sent)
      report($sformatf("Dahlia-PF frame of S %0d: %0d represented + %0d lost, its links carried %0d objects",
                       slot_start, represented, lost, sent));
    if (objects_of_slot.exists(slot_start)) objects_of_slot.delete(slot_start);
    check_particle(slot_start);
  endfunction

  function automatic void take_frame();
    if (handled == frame_count) return;
    handled = frame_count;
    check_dpf_frame();
  endfunction

  always @(posedge clk) begin
    if (cycle > 0 && cycle <= end_cycle) begin
      check_block_links();
      count_objects();
    end
    take_frame();
  end

  function automatic int total_errors();
    return errors + u_tf_player.u_apb.errors + u_calo_player.u_apb.errors + u_dpf_player.u_apb.errors +
        u_tf_monitor.errors + u_tf_scoreboard.errors + u_calo_monitor.total_errors() +
        u_calo_scoreboard.total_errors() + u_dpf_monitor.errors + u_dpf_scoreboard.errors;
  endfunction

  function automatic int total_passed();
    return u_tf_scoreboard.passed + u_calo_scoreboard.passed + u_dpf_scoreboard.passed + u_tf_player.u_apb.passed +
        u_calo_player.u_apb.passed + u_dpf_player.u_apb.passed + particles_checked;
  endfunction

  function automatic void final_checks();
    int missing;
    $display("chain: %0d Dahlia-PF frames checked for link flags and balance, %0d objects", chain_frames,
             chain_objects);
    $display("chain: objects on Dahlia-PF's links 0 to 4: %0d %0d %0d %0d %0d, most in one slot %0d %0d %0d %0d %0d",
             objects_of_link[0], objects_of_link[1], objects_of_link[2], objects_of_link[3], objects_of_link[4],
             most_of_link[0], most_of_link[1], most_of_link[2], most_of_link[3], most_of_link[4]);
    if (chain_frames < u_dpf_scoreboard.expected_events || chain_objects == 0) begin
      errors++;
      $display("ERROR: chain checked %0d frames of %0d and %0d objects", chain_frames,
               u_dpf_scoreboard.expected_events, chain_objects);
    end
    if (particles.num() == 0) begin
      for (int l = 0; l < DPF_LINKS; l++) begin
        if (objects_of_link[l] == 0) begin
          errors++;
          $display("ERROR: chain sent no object on Dahlia-PF's link %0d", l);
        end
      end
      return;
    end
    missing = 0;
    foreach (particles[slot_start]) if (!particles_seen.exists(slot_start)) missing++;
    $display("particles: %0d of %0d particles give their candidate, %0d small extra neutrals", particles_checked,
             particles.num(), extra_neutrals);
    if (missing > 0) begin
      errors++;
      $display("ERROR: %0d particles have no Dahlia-PF frame", missing);
    end
  endfunction

  initial begin
    for (int l = 0; l < DPF_LINKS; l++) begin
      objects_of_link[l] = 0;
      most_of_link[l] = 0;
      slot_link_objects[l] = 0;
    end
    if (!$value$plusargs("tf_stim=%s", path[0])) file_fatal("+tf_stim", 0, "plusarg missing");
    if (!$value$plusargs("tf_exp=%s", path[1])) file_fatal("+tf_exp", 0, "plusarg missing");
    if (!$value$plusargs("calo_stim=%s", path[2])) file_fatal("+calo_stim", 0, "plusarg missing");
    if (!$value$plusargs("calo_exp=%s", path[3])) file_fatal("+calo_exp", 0, "plusarg missing");
    if (!$value$plusargs("dpf_stim=%s", path[4])) file_fatal("+dpf_stim", 0, "plusarg missing");
    if (!$value$plusargs("dpf_exp=%s", path[5])) file_fatal("+dpf_exp", 0, "plusarg missing");
    if ($value$plusargs("particles=%s", path[6])) begin
      tracks_played = 1'b1;
      load_particles(path[6]);
    end
    if ($bits(u_calo.status) != CALO_STATUS_W) file_fatal("dpf_calo_top", 0, "status width");

    u_tf_player.load(path[0]);
    u_tf_player.require("N_QPT", longint'(N_QPT));
    u_tf_player.require("N_PHI", longint'(N_PHI));
    u_tf_player.require("N_STUBS", longint'(N_STUBS));
    u_calo_player.load(path[2]);
    u_calo_player.require("N_ETA", longint'(N_ETA));
    u_calo_player.require("N_CORE", longint'(N_CORE));
    u_calo_player.require("N_JETS", longint'(N_JETS));
    u_calo_player.require("OUT_DELAY", longint'(OUT_DELAY));
    u_dpf_player.load(path[4]);
    u_dpf_player.require("N_REGIONS", longint'(N_REGIONS));
    u_dpf_player.require("N_TRK", longint'(N_TRK));
    u_dpf_player.require("OUT_OFFSET", longint'(out_offset(N_REGIONS)));
    end_cycle = u_tf_player.end_cycle;
    if (u_calo_player.end_cycle != end_cycle || u_dpf_player.end_cycle != end_cycle)
      file_fatal(path[4], 0, "the three stimuli end in different cycles");
    u_tf_scoreboard.load(path[1], end_cycle);
    u_calo_scoreboard.load(path[3], end_cycle);
    u_dpf_scoreboard.load(path[5], out_offset(N_REGIONS), end_cycle);
    $display("chain: %0d track finder, %0d calorimeter trigger and %0d Dahlia-PF events expected, %0d cycles",
             u_tf_scoreboard.expected_events, u_calo_scoreboard.expected_events, u_dpf_scoreboard.expected_events,
             end_cycle + 1);

    fork
      u_tf_player.run();
      u_calo_player.run();
      u_dpf_player.run();
    join

    u_tf_scoreboard.final_check();
    u_calo_scoreboard.final_check();
    u_dpf_scoreboard.final_check();
    final_checks();
    finish_run(total_passed(), total_errors());
  end

  always @(posedge clk) watchdog(cycle, end_cycle, total_passed(), total_errors());

endmodule
