class tb_axil_drv;
  virtual tb_ctl_if vif;
  tb_rng rng;
  int unsigned max_delay;
  int unsigned timeout = 20000;
  realtime write_accepted;                   // rising edge that took the last address or data of a write
  local semaphore write_lock;
  local semaphore read_lock;

  function new(virtual tb_ctl_if vif, tb_rng rng);
    this.vif = vif;
    this.rng = rng;
    write_lock = new(1);
    read_lock = new(1);
  endfunction

  function void idle();
    vif.axil_req = '0;
  endfunction

  // Signals change at the falling edge and are sampled at the rising edge.
  // With now set the request is driven at once, which the caller uses to hit
  // the first rising edge after reset.
  task write(bit [15:0] address, bit [31:0] value, bit [3:0] strobe = 4'hF, bit now = 1'b0);
    int unsigned aw_delay = rng.range(0, max_delay);
    int unsigned w_delay = rng.range(0, max_delay);
    int unsigned b_delay = rng.range(0, max_delay);
    int unsigned cycle = 0;
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    bit b_done = 1'b0;

    write_lock.get(1);
    if (!now) @(negedge vif.clk);
    vif.axil_req.aw.addr = address;
    vif.axil_req.aw.prot = 3'b000;
    vif.axil_req.w.data = value;
    vif.axil_req.w.strb = strobe;
    while (!(aw_done && w_done && b_done)) begin
      vif.axil_req.aw_valid = !aw_done && cycle >= aw_delay;
      vif.axil_req.w_valid = !w_done && cycle >= w_delay;
      vif.axil_req.b_ready = aw_done && w_done && cycle >= b_delay;
      @(posedge vif.clk);
      if (!vif.rst_n) break;
      if (!(aw_done && w_done) && (aw_done || vif.axil_req.aw_valid && vif.axil_rsp.aw_ready)
          && (w_done || vif.axil_req.w_valid && vif.axil_rsp.w_ready))
        write_accepted = $realtime;
      if (vif.axil_req.aw_valid && vif.axil_rsp.aw_ready) aw_done = 1'b1;
      if (vif.axil_req.w_valid && vif.axil_rsp.w_ready) w_done = 1'b1;
      if (vif.axil_req.b_ready && vif.axil_rsp.b_valid) begin
        b_done = 1'b1;
        tb_log::check(vif.axil_rsp.b_resp == 2'b00, $sformatf("axil: write 0x%04x got response %0d", address, vif.axil_rsp.b_resp));
      end
      @(negedge vif.clk);
      cycle++;
      if (cycle > timeout) begin
        tb_log::error($sformatf("axil: write 0x%04x not finished after %0d cycles", address, timeout));
        break;
      end
    end
    vif.axil_req.aw_valid = 1'b0;
    vif.axil_req.w_valid = 1'b0;
    vif.axil_req.b_ready = 1'b0;
    tb_log::note($sformatf("axil: wrote 0x%08x to 0x%04x", value, address));
    write_lock.put(1);
  endtask

  task read(bit [15:0] address, output bit [31:0] value, input bit now = 1'b0);
    int unsigned ar_delay = rng.range(0, max_delay);
    int unsigned r_delay = rng.range(0, max_delay);
    int unsigned cycle = 0;
    bit ar_done = 1'b0;
    bit r_done = 1'b0;

    value = 32'h0;
    read_lock.get(1);
    if (!now) @(negedge vif.clk);
    vif.axil_req.ar.addr = address;
    vif.axil_req.ar.prot = 3'b000;
    while (!(ar_done && r_done)) begin
      vif.axil_req.ar_valid = !ar_done && cycle >= ar_delay;
      vif.axil_req.r_ready = ar_done && cycle >= r_delay;
      @(posedge vif.clk);
      if (!vif.rst_n) break;
      if (vif.axil_req.ar_valid && vif.axil_rsp.ar_ready) ar_done = 1'b1;
      if (vif.axil_req.r_ready && vif.axil_rsp.r_valid) begin
        r_done = 1'b1;
        value = vif.axil_rsp.r_data;
        tb_log::check(vif.axil_rsp.r_resp == 2'b00, $sformatf("axil: read 0x%04x got response %0d", address, vif.axil_rsp.r_resp));
      end
      @(negedge vif.clk);
      cycle++;
      if (cycle > timeout) begin
        tb_log::error($sformatf("axil: read 0x%04x not finished after %0d cycles", address, timeout));
        break;
      end
    end
    vif.axil_req.ar_valid = 1'b0;
    vif.axil_req.r_ready = 1'b0;
    read_lock.put(1);
  endtask

  task expect_read(bit [15:0] address, bit [31:0] expected, bit [31:0] mask = 32'hFFFF_FFFF, string name = "");
    bit [31:0] value;
    read(address, value);
    tb_log::check((value & mask) == (expected & mask),
                  $sformatf("register %s at 0x%04x reads 0x%08x, expected 0x%08x (mask 0x%08x)", name, address, value, expected, mask));
  endtask
endclass
