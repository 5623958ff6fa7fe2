// Predictor reset sweep at the ports

class dif_sweep_check;

  localparam longint unsigned SWEEP_LENGTH = 4096;

  virtual dif_ifu_if vif;

  int errors;
  int messages;

  // Sweep position and redirects
  bit reset_seen;
  longint unsigned position;
  longint unsigned first_accept;
  bit backend_accepted;

  // Figures
  int sweeps_ended;
  int reset_winners;
  int sweeps_replaced;

  function new(virtual dif_ifu_if vif);
    this.vif = vif;
  endfunction

  function void fail(string message);
    errors++;
    messages++;
    if (messages <= 20) $display("ERROR [%0d] sweep: %s", vif.cycle, message);
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      sample();
    end
  endtask

  function string describe_winner(trace_t tr);
    if (tr.redirect_valid !== 1'b1) return "no winner";
    return $sformatf("%s winner idx %0d target %h", tr.redirect_src.name(), tr.redirect_idx,
                     tr.redirect_target);
  endfunction

  function void sample();
    trace_t tr;
    bit in_sweep;
    bit reset_winner;
    tr = vif.trace;
    reset_winner = tr.redirect_valid === 1'b1 && tr.redirect_src == RSRC_RESET;

    // Restart the count in every reset cycle
    if (vif.rst_n !== 1'b1) begin
      if (reset_winner)
        fail($sformatf("in reset: expected no reset winner, seen %s", describe_winner(tr)));
      reset_seen = 1'b1;
      position = 0;
      backend_accepted = 1'b0;
      return;
    end
    if (!reset_seen) return;
    position++;
    in_sweep = position <= SWEEP_LENGTH;

    // Note a back-end redirect that the port takes during the sweep
    if (in_sweep && vif.redirect_valid === 1'b1 && vif.redirect_ready === 1'b1 &&
        !backend_accepted) begin
      backend_accepted = 1'b1;
      first_accept = position;
    end

    // Check sweep_busy and the absence of blocks
    if (tr.sweep_busy !== in_sweep)
      fail($sformatf("cycle %0d after reset: expected sweep_busy %0d, seen %b", position, in_sweep,
                     tr.sweep_busy));
    if (in_sweep && tr.alloc_valid !== 1'b0)
      fail($sformatf("sweep cycle %0d: expected no block, seen alloc_valid %b idx %0d start %h",
                     position, tr.alloc_valid, tr.alloc_idx, tr.alloc_pred.start));

    // Check the reset winner of the last sweep cycle
    if (position == SWEEP_LENGTH) begin
      sweeps_ended++;
      if (backend_accepted && reset_winner) begin
        fail($sformatf("sweep cycle %0d: expected no reset winner after the back-end redirect of sweep cycle %0d, seen %s",
                       position, first_accept, describe_winner(tr)));
      end else if (backend_accepted) begin
        sweeps_replaced++;
        $display("[%0d] sweep: ended, back-end redirect accepted in sweep cycle %0d, last cycle has %s",
                 vif.cycle, first_accept, describe_winner(tr));
      end else if (!reset_winner || tr.redirect_idx != '0 ||
                   tr.redirect_target != vif.reset_vector) begin
        fail($sformatf("sweep cycle %0d: expected RSRC_RESET winner idx 0 target %h, seen %s",
                       position, vif.reset_vector, describe_winner(tr)));
      end else begin
        reset_winners++;
        $display("[%0d] sweep: ended, reset winner to %h", vif.cycle, tr.redirect_target);
      end
    end else if (reset_winner) begin
      fail($sformatf("cycle %0d after reset: expected no reset winner outside sweep cycle %0d, seen %s",
                     position, SWEEP_LENGTH, describe_winner(tr)));
    end
  endfunction

  function void report();
    $display("sweep: %0d sweeps ended, %0d with the reset winner, %0d with a back-end redirect, %0d errors",
             sweeps_ended, reset_winners, sweeps_replaced, errors);
    if (sweeps_ended == 0) fail("no sweep ran to its last cycle");
  endfunction

endclass
