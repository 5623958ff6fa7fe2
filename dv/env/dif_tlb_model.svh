// Page-table walker model on the TLB miss port

class dif_tlb_model;

  virtual dif_ifu_if vif;
  dif_cfg cfg;
  dif_mem_image mem;

  int errors;
  bit outstanding;
  tlb_req_t request;
  walk_t answer;
  longint unsigned answer_cycle;

  bit req_waiting;
  tlb_req_t req_previous;

  longint unsigned last_request[bit [VPN_W-1:0]];
  int requests;
  int faults;
  int level_count[4];

  function new(virtual dif_ifu_if vif, dif_cfg cfg, dif_mem_image mem);
    this.vif = vif;
    this.cfg = cfg;
    this.mem = mem;
  endfunction

  function void fail(string message);
    errors++;
    $display("ERROR [%0d] tlb: %s", vif.cycle, message);
  endfunction

  task reset();
    outstanding = 1'b0;
    req_waiting = 1'b0;
    vif.tlb_req_ready <= 1'b0;
    vif.tlb_resp_valid <= 1'b0;
  endtask

  bit was_active;

  task step(bit active);
    tlb_resp_t response;
    if (!active || !was_active) begin
      reset();
      was_active = active;
      if (!active) return;
    end

    // Take the request of the cycle that ended
    if (req_waiting && vif.tlb_req_valid && vif.tlb_req != req_previous)
      fail("request payload changed while waiting");
    if (vif.tlb_req_valid && outstanding) fail("request while another is outstanding");
    if (vif.tlb_req_valid && vif.tlb_req_ready) begin
      request = vif.tlb_req;
      last_request[request.vpn] = vif.cycle;
      answer = mem.walk(request.vpn, request.sv48);
      answer_cycle = vif.cycle + $urandom_range(cfg.tlb_latency_min, cfg.tlb_latency_max);
      outstanding = 1'b1;
      requests++;
    end
    req_waiting = vif.tlb_req_valid && !vif.tlb_req_ready;
    req_previous = vif.tlb_req;

    // Answer in a single cycle
    vif.tlb_resp_valid <= 1'b0;
    if (outstanding && vif.cycle >= answer_cycle) begin
      response.status = answer.status;
      response.ppn = answer.mapped ? answer.ppn : '0;
      response.level = answer.level;
      response.x = answer.x;
      response.u = answer.u;
      response.g = answer.g;
      vif.tlb_resp <= response;
      vif.tlb_resp_valid <= 1'b1;
      outstanding = 1'b0;
      if (answer.status != TLB_OK) faults++;
      else level_count[answer.level]++;
    end
    vif.tlb_req_ready <= $urandom_range(0, 99) < cfg.tlb_ready_percent;
  endtask

  function void report();
    $display("tlb: %0d walks (%0d 4K, %0d 2M, %0d 1G, %0d 512G), %0d faults, %0d errors",
             requests, level_count[0], level_count[1], level_count[2], level_count[3], faults,
             errors);
  endfunction

endclass
