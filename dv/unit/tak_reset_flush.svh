// Port resets and flushes for the dedup and monitor testbenches, included in the module body.
// The includer names its output port port_valid, port_last and port_flush_busy.

  // Flush with the port stalled in the middle of a frame
  task automatic stalled_flush();
    int waited = 0;
    hold_ready = 1;
    while (!(port_valid && (!port_last || rx_open)) && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    repeat ($urandom_range(1, 5)) @(posedge clk);
    flush_done = 0;
    flush_req  = 1;
    wait (flush_done);
    @(posedge clk);
    repeat ($urandom_range(0, 40)) @(posedge clk);
    if (!port_flush_busy && port_valid) begin
      $error("flush done while a beat is still held");
      errors++;
    end
    hold_ready = 0;
    waited = 0;
    while (port_flush_busy) begin
      @(posedge clk);
      if (++waited > 5000) $fatal(1, "watchdog: flush busy not cleared within 5000 cycles");
    end
  endtask

  // Resets and flushes spread evenly over the events
  task automatic reset_and_flush(int e);
    if (resets > 0 && e > 0 && (e % (num_events / (resets + 1))) == num_events / (resets + 1) / 2) begin
      repeat ($urandom_range(0, 300)) @(posedge clk);
      reset_clear = 0;
      reset_req   = 1;
      wait (reset_clear);
    end
    if (flushes > 0 && e > 0 && (e % (num_events / (flushes + 1))) == 0) begin
      if ($urandom_range(0, 3) != 0) begin
        stalled_flush();
      end else begin
        repeat ($urandom_range(0, 200)) @(posedge clk);
        flush_done = 0;
        flush_req  = 1;
        wait (flush_done);
        @(posedge clk);
        @(posedge clk);
      end
    end
  endtask
