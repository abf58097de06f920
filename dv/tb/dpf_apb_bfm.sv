// APB4 master playing W and RD lines, access phase from the entry's cycle until pready
module dpf_apb_bfm #(
    parameter int ADDR_W = 12,
    parameter int READY_LIMIT = 1000
) (
    input logic clk,
    input int cycle,

    output logic psel,
    output logic penable,
    output logic pwrite,
    output logic [ADDR_W-1:0] paddr,
    output logic [31:0] pwdata,
    output logic [3:0] pstrb,
    output logic [2:0] pprot,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr
);

  typedef struct {
    int cycle;
    int line;
    bit write;
    logic [ADDR_W-1:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    bit check_data;
    bit err;
  } access_t;

  access_t accesses[$];
  int errors = 0;
  int checks = 0;
  int passed = 0;
  bit done = 1'b0;
  int now = 0;

  logic ready_seen;
  logic error_seen;
  logic [31:0] rdata_seen;

  // Edge samples, read by the tasks one time unit after the edge
  always @(posedge clk) begin
    ready_seen <= pready;
    error_seen <= pslverr;
    rdata_seen <= prdata;
  end

  // Idle response
  // The response flops hold a value only in the access phase, so outside it any other value is an error. The check
  // starts at the first pready, because before it the flops may not have seen the APB reset.
  bit response_known = 1'b0;

  always @(posedge clk) begin
    if (pready === 1'b1) response_known <= 1'b1;
    if (response_known && !(psel === 1'b1 && penable === 1'b1) &&
        (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== 32'd0))
      report($sformatf("pready %b pslverr %b prdata %08h outside an access phase", pready, pslverr, prdata));
  end

  function automatic string add(input int access_cycle, input int line, input bit write,
                                input logic [ADDR_W-1:0] addr, input logic [31:0] data, input logic [3:0] strb,
                                input bit check_data, input bit err);
    access_t entry;
    if (access_cycle < 1) return "an APB access phase needs a setup cycle before it";
    if (accesses.size() > 0 && access_cycle < accesses[$].cycle + 3)
      return $sformatf("APB access in cycle %0d is less than 3 cycles after the one in cycle %0d", access_cycle,
                       accesses[$].cycle);
    entry.cycle = access_cycle;
    entry.line = line;
    entry.write = write;
    entry.addr = addr;
    entry.data = data;
    entry.strb = strb;
    entry.check_data = check_data;
    entry.err = err;
    accesses.push_back(entry);
    return "";
  endfunction

  function automatic void report(input string text);
    errors++;
    if (errors <= 50) $display("ERROR cycle %0d: apb: %s", now, text);
  endfunction

  function automatic void idle();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  endfunction

  task automatic next_cycle();
    @(posedge clk);
    #1;
    now = cycle;
  endtask

  // Setup in this cycle, access from the next one until pready
  task automatic transfer(input access_t entry);
    int waited;
    bit early;
    bit ready;
    bit good;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = entry.write;
    paddr = entry.addr;
    pwdata = entry.write ? entry.data : 32'd0;
    pstrb = entry.write ? entry.strb : 4'd0;
    pprot = '0;
    next_cycle();
    penable = 1'b1;

    // Decode cycle
    next_cycle();
    waited = 1;
    early = ready_seen === 1'b1;

    // Held until pready, also across an APB reset
    while (ready_seen !== 1'b1 && waited < READY_LIMIT) begin
      next_cycle();
      waited++;
    end
    ready = ready_seen === 1'b1;
    idle();

    checks++;
    good = 1'b1;
    if (early) begin
      report($sformatf("stim line %0d: %s %03h in cycle %0d: pready in the first access cycle", entry.line,
                       entry.write ? "write" : "read", entry.addr, entry.cycle));
      good = 1'b0;
    end else if (!ready) begin
      report($sformatf("stim line %0d: %s %03h got no pready in %0d cycles", entry.line,
                       entry.write ? "write" : "read", entry.addr, READY_LIMIT));
      good = 1'b0;
    end else if (entry.write) begin
      if (error_seen !== entry.err) begin
        report($sformatf("stim line %0d: write %03h data %08h strb %h in cycle %0d: pslverr %b, expected %0d",
                         entry.line, entry.addr, entry.data, entry.strb, entry.cycle, error_seen, entry.err));
        good = 1'b0;
      end
    end else begin
      if (error_seen !== entry.err) begin
        report($sformatf("stim line %0d: read %03h in cycle %0d: pslverr %b, expected %0d", entry.line, entry.addr,
                         entry.cycle, error_seen, entry.err));
        good = 1'b0;
      end
      if (entry.check_data && rdata_seen !== entry.data) begin
        report($sformatf("stim line %0d: read %03h in cycle %0d: prdata %08h, expected %08h", entry.line,
                         entry.addr, entry.cycle, rdata_seen, entry.data));
        good = 1'b0;
      end
    end
    if (good) passed++;
  endtask

  // Started at the cycle 0 drive point, so now follows the player's cycle
  task automatic run();
    idle();
    now = 0;
    foreach (accesses[i]) begin
      if (accesses[i].cycle - 1 < now)
        report($sformatf("stim line %0d: access due in cycle %0d starts late, the one before is still waiting",
                         accesses[i].line, accesses[i].cycle));
      while (now < accesses[i].cycle - 1) next_cycle();
      transfer(accesses[i]);
    end
    done = 1'b1;
  endtask

endmodule
