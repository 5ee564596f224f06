// Reset sequence and the check of the control outputs

  int unknown_cycles = 0;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk_i);
    if ($isunknown(control)) begin
      $display("GLS FAIL: control outputs %b in reset (%s)", control, CONTROL_NAMES);
      unknown_cycles++;
    end

    // The reset is released just after an edge, as the synchronizer does.
    #100 rst_ni = 1'b1;

    repeat (CHECK_CYCLES) begin
      @(posedge clk_i);
      #(CLOCK_HALF_PS - 100);
      if ($isunknown(control)) begin
        if (unknown_cycles < 10) begin
          $display("GLS FAIL: control outputs %b at %0t ps (%s)", control, $time, CONTROL_NAMES);
        end
        unknown_cycles++;
      end
    end

    if (unknown_cycles == 0) begin
      $display("GLS PASS: %0d control outputs known for %0d cycles after reset", $bits(control),
               CHECK_CYCLES);
    end else begin
      $display("GLS FAIL: %0d cycles with an unknown control output", unknown_cycles);
    end
    $finish;
  end
