// Gate-level reset from unknown state

`timescale 1ns / 1ps

module srr_gl_reset_tb;

  import srr_pkg::*;

  localparam realtime HalfPeriod = 5.2;
  localparam int unsigned IdleCycles = 4;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned RunCycles = 64;

  logic                        clk;
  logic                        rst_n;

  srr_axi_req_t [NumCores-1:0] core_axi_req;
  srr_axi_rsp_t [NumCores-1:0] core_axi_rsp;
  srr_commit_t  [NumCores-1:0] core_commit;
  logic         [NumCores-1:0] core_parity_error;
  logic         [NumCores-1:0] core_halted;
  srr_restore_t [NumCores-1:0] core_restore;
  srr_axi_req_t                mem_axi_req;
  srr_axi_rsp_t                mem_axi_rsp;
  srr_apb_req_t                apb_req;
  srr_apb_rsp_t                apb_rsp;
  logic                        irq;
  logic                        reset_request;

  srr_top u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .core_axi_req_i     (core_axi_req),
      .core_axi_rsp_o     (core_axi_rsp),
      .core_commit_i      (core_commit),
      .core_parity_error_i(core_parity_error),
      .core_halted_i      (core_halted),
      .core_restore_o     (core_restore),
      .mem_axi_req_o      (mem_axi_req),
      .mem_axi_rsp_i      (mem_axi_rsp),
      .apb_req_i          (apb_req),
      .apb_rsp_o          (apb_rsp),
      .irq_o              (irq),
      .reset_request_o    (reset_request)
  );

  // Control outputs by name
  localparam int unsigned NumControls = NumCores * 5 + 5 + 2 + NumCores * 4 + 2;

  string control_name[NumControls];
  logic  control_value[NumControls];
  int    unknown_cycles[NumControls];

  always_comb begin
    int index;
    index = 0;
    for (int core = 0; core < NumCores; core++) begin
      control_value[index+0] = core_axi_rsp[core].aw_ready;
      control_value[index+1] = core_axi_rsp[core].w_ready;
      control_value[index+2] = core_axi_rsp[core].b_valid;
      control_value[index+3] = core_axi_rsp[core].ar_ready;
      control_value[index+4] = core_axi_rsp[core].r_valid;
      index += 5;
    end
    control_value[index+0] = mem_axi_req.aw_valid;
    control_value[index+1] = mem_axi_req.w_valid;
    control_value[index+2] = mem_axi_req.b_ready;
    control_value[index+3] = mem_axi_req.ar_valid;
    control_value[index+4] = mem_axi_req.r_ready;
    index += 5;
    control_value[index+0] = apb_rsp.pready;
    control_value[index+1] = apb_rsp.pslverr;
    index += 2;
    for (int core = 0; core < NumCores; core++) begin
      control_value[index+0] = core_restore[core].abort;
      control_value[index+1] = core_restore[core].halt;
      control_value[index+2] = core_restore[core].beat_valid;
      control_value[index+3] = core_restore[core].restart;
      index += 4;
    end
    control_value[index+0] = irq;
    control_value[index+1] = reset_request;
  end

  initial begin
    int index;
    index = 0;
    for (int core = 0; core < NumCores; core++) begin
      control_name[index+0] = $sformatf("core%0d AWREADY", core);
      control_name[index+1] = $sformatf("core%0d WREADY", core);
      control_name[index+2] = $sformatf("core%0d BVALID", core);
      control_name[index+3] = $sformatf("core%0d ARREADY", core);
      control_name[index+4] = $sformatf("core%0d RVALID", core);
      index += 5;
    end
    control_name[index+0] = "memory AWVALID";
    control_name[index+1] = "memory WVALID";
    control_name[index+2] = "memory BREADY";
    control_name[index+3] = "memory ARVALID";
    control_name[index+4] = "memory RREADY";
    index += 5;
    control_name[index+0] = "PREADY";
    control_name[index+1] = "PSLVERR";
    index += 2;
    for (int core = 0; core < NumCores; core++) begin
      control_name[index+0] = $sformatf("restore%0d abort", core);
      control_name[index+1] = $sformatf("restore%0d halt", core);
      control_name[index+2] = $sformatf("restore%0d beat valid", core);
      control_name[index+3] = $sformatf("restore%0d restart", core);
      index += 4;
    end
    control_name[index+0] = "irq";
    control_name[index+1] = "reset request";
  end

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  // Run from unknown state: clock with the reset released, then assert and release it
  initial begin
    int failures;

    core_axi_req = '0;
    core_commit = '0;
    core_parity_error = '0;
    core_halted = '1;
    mem_axi_rsp = '0;
    apb_req = '0;
    for (int index = 0; index < NumControls; index++) begin
      unknown_cycles[index] = 0;
    end

    $display("gl-reset: %0d cycles from unknown state with the reset released", IdleCycles);
    rst_n = 1'b1;
    repeat (IdleCycles) @(negedge clk);
    failures = 0;
    for (int index = 0; index < NumControls; index++) begin
      if ($isunknown(control_value[index])) begin
        failures++;
      end
    end
    $display("gl-reset: %0d of %0d control outputs unknown before the reset", failures,
             NumControls);

    $display("gl-reset: reset asserted for %0d cycles", ResetCycles);
    rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);

    // Check the last reset cycle and every cycle after the release
    $display("gl-reset: checking %0d control outputs in the last reset cycle and %0d cycles after",
             NumControls, RunCycles);
    for (int cycle = 0; cycle <= RunCycles; cycle++) begin
      if (cycle == 1) begin
        rst_n = 1'b1;
        $display("gl-reset: reset released");
      end
      for (int index = 0; index < NumControls; index++) begin
        if ($isunknown(control_value[index])) begin
          unknown_cycles[index]++;
        end
      end
      @(negedge clk);
    end

    // Report every output
    failures = 0;
    for (int index = 0; index < NumControls; index++) begin
      if (unknown_cycles[index] != 0) begin
        $display("gl-reset: FAIL %-20s unknown in %0d of %0d checked cycles", control_name[index],
                 unknown_cycles[index], RunCycles + 1);
        failures++;
      end else begin
        $display("gl-reset: %-20s known, %b at the end", control_name[index], control_value[index]);
      end
    end

    if (failures == 0) begin
      $display("gl-reset: PASSED, %0d control outputs known", NumControls);
    end else begin
      $display("gl-reset: FAILED, %0d of %0d control outputs unknown", failures, NumControls);
    end
    $finish;
  end

endmodule
