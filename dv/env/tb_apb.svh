// APB driver and interrupt monitor

class tb_apb_op;
  bit        write;
  bit [11:0] addr;
  bit [31:0] wdata;
  bit [3:0]  strb;
  bit [31:0] rdata;
  bit        slverr;
  bit        done;
  int        issue_edge;
  int        done_edge;
endclass

class tb_apb;
  string             name;
  virtual tb_side_if vif;
  tb_apb_op          queue[$];
  tb_apb_op          cur;
  int                phase;     // 0 idle, 1 setup, 2 access
  int                irq_rises;
  bit                irq_prev;
  int                ops;
  bit                start_in_reset;
  int                reset_wait_cycles;
  int                ready_in_reset;
  int                write_edge[bit [11:0]];   // last completed write of each offset

  function new(string name, virtual tb_side_if vif);
    this.name = name;
    this.vif = vif;
  endfunction

  function void reset_bus();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  task automatic drive();
    if (phase == 2 && cur.done) begin
      phase = 0;
      cur = null;
    end
    if (phase == 1) phase = 2;
    if (phase == 0 && queue.size() != 0 && (!vif.rst || start_in_reset)) begin
      cur = queue.pop_front();
      cur.issue_edge = tb_log::cyc;
      phase = 1;
    end
    if (phase == 0) begin
      vif.psel = 1'b0;
      vif.penable = 1'b0;
    end else begin
      vif.psel = 1'b1;
      vif.penable = (phase == 2);
      vif.pwrite = cur.write;
      vif.paddr = cur.addr;
      vif.pwdata = cur.write ? cur.wdata : 32'h0;
      vif.pstrb = cur.write ? cur.strb : 4'h0;
      vif.pprot = 3'b000;
    end
  endtask

  task automatic sample();
    if (vif.irq === 1'b1 && !irq_prev) irq_rises++;
    irq_prev = (vif.irq === 1'b1);

    // Ready stays low through reset
    if (phase == 2 && vif.rst === 1'b1 && vif.use_partner !== 1'b1) begin
      if (vif.pready !== 1'b0) begin
        ready_in_reset++;
        tb_log::error(name, $sformatf("pready %b in an access phase while rst is high", vif.pready));
      end else reset_wait_cycles++;
      return;
    end
    if (phase == 2 && vif.pready === 1'b1) begin
      cur.rdata = vif.prdata;
      cur.slverr = (vif.pslverr === 1'b1);
      cur.done = 1'b1;
      cur.done_edge = tb_log::cyc;
      if (cur.write) write_edge[cur.addr] = tb_log::cyc;
      ops++;
    end
  endtask

  function tb_apb_op post(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb);
    tb_apb_op op;
    op = new();
    op.write = write;
    op.addr = addr;
    op.wdata = wdata;
    op.strb = strb;
    queue.push_back(op);
    return op;
  endfunction

  task automatic wait_op(tb_apb_op op);
    int guard;
    guard = 0;
    while (!op.done) begin
      @(posedge vif.clk);
      guard++;
      if (guard > 1000) begin
        tb_log::error(name, $sformatf("APB access to %03h never completed", op.addr));
        return;
      end
    end
  endtask

  task automatic write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    tb_apb_op op;
    op = post(1'b1, addr, data, strb);
    wait_op(op);
    if (op.slverr) tb_log::error(name, $sformatf("PSLVERR on write to %03h", addr));
  endtask

  task automatic read(bit [11:0] addr, output bit [31:0] data);
    tb_apb_op op;
    op = post(1'b0, addr, 0, 0);
    wait_op(op);
    data = op.rdata;
    if (op.slverr) tb_log::error(name, $sformatf("PSLVERR on read of %03h", addr));
  endtask

  task automatic read_check(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] data;
    read(addr, data);
    if ((data & mask) != (expected & mask))
      tb_log::error(name, $sformatf("%s at %03h reads %h, expected %h (mask %h)", what, addr, data, expected, mask));
  endtask
endclass
