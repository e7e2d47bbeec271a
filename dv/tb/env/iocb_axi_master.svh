class iocb_axi_master;
  virtual iocb_axi_if vif;
  iocb_scoreboard     scoreboard;
  int                 bus_bytes;

  // Backpressure, in percent of cycles
  int aw_percent = 100;
  int w_percent = 100;
  int ar_percent = 100;
  int b_ready_percent = 100;
  int r_ready_percent = 100;
  bit w_paused;                         // no W beat is offered while set

  iocb_axi_burst aw_queue[$];
  iocb_axi_burst w_queue[$];
  iocb_axi_burst ar_queue[$];
  bit            aw_accepted[int];
  int            w_beat;

  bit aw_valid;
  bit w_valid;
  bit ar_valid;

  // Throughput counters
  int w_beats;
  int w_first_cycle = -1;
  int w_last_cycle;
  int r_beats;
  int r_first_cycle = -1;
  int r_last_cycle;

  function new(virtual iocb_axi_if vif, iocb_scoreboard scoreboard, int bus_bytes);
    this.vif = vif;
    this.scoreboard = scoreboard;
    this.bus_bytes = bus_bytes;
  endfunction

  function void push(iocb_axi_burst burst);
    if (burst.is_write) begin
      aw_queue.push_back(burst);
      w_queue.push_back(burst);
    end else begin
      ar_queue.push_back(burst);
    end
  endfunction

  function bit idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0;
  endfunction

  function int queued();
    return aw_queue.size() + ar_queue.size();
  endfunction

  function void forget();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    aw_accepted.delete();
    w_beat = 0;
    aw_valid = 0;
    w_valid = 0;
    ar_valid = 0;
  endfunction

  static function bit chance(int percent);
    return percent >= 100 || int'($urandom_range(99, 0)) < percent;
  endfunction

  function void drive_idle();
    vif.awvalid <= 1'b0;
    vif.wvalid <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready <= 1'b0;
    vif.rready <= 1'b0;
    aw_valid = 0;
    w_valid = 0;
    ar_valid = 0;
  endfunction

  // Called at every rising edge, with the values from before the edge.
  function void tick(int cycle);
    if (!vif.rst_n) begin
      drive_idle();
      return;
    end

    // HANDSHAKES
    if (aw_valid && vif.awready) begin
      iocb_axi_burst burst = aw_queue.pop_front();
      aw_accepted[burst.serial] = 1;
      scoreboard.write_accepted(burst, cycle);
      aw_valid = 0;
    end
    if (w_valid && vif.wready) begin
      iocb_axi_burst burst = w_queue[0];
      w_beats++;
      if (w_first_cycle < 0) w_first_cycle = cycle;
      w_last_cycle = cycle;
      w_valid = 0;
      if (w_beat == burst.len) begin
        void'(w_queue.pop_front());
        aw_accepted.delete(burst.serial);
        w_beat = 0;
      end else begin
        w_beat++;
      end
    end
    if (ar_valid && vif.arready) begin
      iocb_axi_burst burst = ar_queue.pop_front();
      scoreboard.read_accepted(burst, cycle);
      ar_valid = 0;
    end
    if (vif.bvalid && vif.bready) begin
      scoreboard.b_seen(int'(vif.bid), vif.bresp, cycle);
    end
    if (vif.rvalid && vif.rready) begin
      r_beats++;
      if (r_first_cycle < 0) r_first_cycle = cycle;
      r_last_cycle = cycle;
      scoreboard.r_seen(int'(vif.rid), vif.rdata, vif.rresp, vif.rlast, vif.ruser, cycle);
    end

    // WRITE ADDRESS
    if (!aw_valid && aw_queue.size() > 0 && chance(aw_percent)) begin
      iocb_axi_burst burst = aw_queue[0];
      aw_valid = 1;
      vif.awid <= 16'(burst.id);
      vif.awaddr <= burst.addr;
      vif.awlen <= 8'(burst.len);
      vif.awsize <= 3'(burst.size);
      vif.awburst <= 2'(burst.burst);
      vif.awuser <= burst.user();
      vif.awlock <= 1'($urandom());
      vif.awcache <= 4'($urandom());
      vif.awprot <= 3'($urandom());
      vif.awqos <= 4'($urandom());
    end
    vif.awvalid <= aw_valid;

    // WRITE DATA
    if (!w_valid && !w_paused && w_queue.size() > 0 && chance(w_percent)) begin
      iocb_axi_burst burst = w_queue[0];
      if (!burst.w_hold && (burst.w_lead != 0 || aw_accepted.exists(burst.serial))) begin
        w_valid = 1;
        vif.wdata <= burst.wdata[w_beat];
        vif.wstrb <= burst.wstrb[w_beat];
        vif.wlast <= (w_beat == burst.len);
      end
    end
    vif.wvalid <= w_valid;

    // READ ADDRESS
    if (!ar_valid && ar_queue.size() > 0 && chance(ar_percent)) begin
      iocb_axi_burst burst = ar_queue[0];
      ar_valid = 1;
      vif.arid <= 16'(burst.id);
      vif.araddr <= burst.addr;
      vif.arlen <= 8'(burst.len);
      vif.arsize <= 3'(burst.size);
      vif.arburst <= 2'(burst.burst);
      vif.aruser <= burst.user();
      vif.arlock <= 1'($urandom());
      vif.arcache <= 4'($urandom());
      vif.arprot <= 3'($urandom());
      vif.arqos <= 4'($urandom());
    end
    vif.arvalid <= ar_valid;

    // RESPONSE READY
    vif.bready <= chance(b_ready_percent);
    vif.rready <= chance(r_ready_percent);
  endfunction
endclass
