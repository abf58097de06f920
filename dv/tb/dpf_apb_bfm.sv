// APB4 master playing W and RD lines
module dpf_apb_bfm #(
    parameter int READY_LIMIT = 1000
) (
    input logic clk,
    input int cycle,

    output logic psel,
    output logic penable,
    output logic pwrite,
    output logic [11:0] paddr,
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
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    bit check_data;
    bit err;
  } access_t;

  access_t accesses[$];
  int errors = 0;
  int checks = 0;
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

  function automatic string add(input int due_cycle, input int line, input bit write, input logic [11:0] addr,
                                input logic [31:0] data, input logic [3:0] strb, input bit check_data,
                                input bit err);
    access_t entry;
    if (accesses.size() > 0 && due_cycle < accesses[$].cycle + 2)
      return $sformatf("APB line in cycle %0d is less than 2 cycles after the one in cycle %0d", due_cycle,
                       accesses[$].cycle);
    entry.cycle = due_cycle;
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
    $display("ERROR cycle %0d: apb: %s", now, text);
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

  // Access phase until pready, returns 0 when the wait ran out
  task automatic access_phase(output bit ready);
    int waited;
    penable = 1'b1;
    waited = 0;
    do begin
      next_cycle();
      waited++;
    end while (ready_seen !== 1'b1 && waited < READY_LIMIT);
    ready = ready_seen === 1'b1;
    idle();
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb, input bit err,
                       input int line);
    bit ready;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    pprot = '0;
    next_cycle();
    access_phase(ready);
    checks++;
    if (!ready) report($sformatf("stim line %0d: write %03h got no pready in %0d cycles", line, addr, READY_LIMIT));
    else if (error_seen !== err)
      report($sformatf("stim line %0d: write %03h data %08h strb %h: pslverr %b, expected %0d", line, addr, data, strb,
                       error_seen, err));
  endtask

  task automatic read(input logic [11:0] addr, input logic [31:0] data, input bit check_data, input bit err,
                      input int line);
    bit ready;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    next_cycle();
    access_phase(ready);
    checks++;
    if (!ready) begin
      report($sformatf("stim line %0d: read %03h got no pready in %0d cycles", line, addr, READY_LIMIT));
    end else begin
      if (error_seen !== err)
        report($sformatf("stim line %0d: read %03h: pslverr %b, expected %0d", line, addr, error_seen, err));
      if (check_data && rdata_seen !== data)
        report($sformatf("stim line %0d: read %03h: prdata %08h, expected %08h", line, addr, rdata_seen, data));
    end
  endtask

  // Started at the cycle 0 drive point, so now tracks the player's cycle
  task automatic run();
    idle();
    now = 0;
    foreach (accesses[i]) begin
      if (accesses[i].cycle < now)
        report($sformatf("stim line %0d: transfer due in cycle %0d starts late, the previous one is still waiting",
                         accesses[i].line, accesses[i].cycle));
      while (now < accesses[i].cycle) next_cycle();
      if (accesses[i].write)
        write(accesses[i].addr, accesses[i].data, accesses[i].strb, accesses[i].err, accesses[i].line);
      else read(accesses[i].addr, accesses[i].data, accesses[i].check_data, accesses[i].err, accesses[i].line);
    end
    done = 1'b1;
  endtask

endmodule
