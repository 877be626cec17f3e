// =============================================================================
// slec_gate_xcheck.v
// Reset from unknown state on the netlist
// =============================================================================

`include "slec_defs.vh"

module slec_gate_xcheck #(
    parameter NUM_CHANNELS = 8,
    parameter NUM_TAPS     = 64,
    parameter NUM_SLOTS    = 4,
    parameter NUM_GROUPS   = 8,
    parameter TONE_EN      = 1,
    parameter CNG_EN       = 1,
    parameter IPNLMS_EN    = 1,
    parameter FRAME_INIT   = 4096,
    parameter QUANTUM_INIT = 64
);

  localparam RESET_CYCLES = 8;
  localparam INIT_CYCLES  = NUM_CHANNELS + 64;
  localparam CHECK_CYCLES = 512;

  reg                        clk;
  reg                        rst_n;
  wire                       s_axis_rin_tready;
  wire                       s_axis_sin_tready;
  wire [   `SLEC_AXIS_W-1:0] m_axis_sout_tdata;
  wire [  `SLEC_TUSER_W-1:0] m_axis_sout_tuser;
  wire                       m_axis_sout_tlast;
  wire                       m_axis_sout_tvalid;
  wire                       s_apb_pready;
  wire [               31:0] s_apb_prdata;
  wire                       s_apb_pslverr;
  wire                       irq;
  wire                       frame_tick;

  integer                    cycle;
  integer                    errors;

  slec_gate_top #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS    (NUM_TAPS),
      .NUM_SLOTS   (NUM_SLOTS),
      .NUM_GROUPS  (NUM_GROUPS),
      .TONE_EN     (TONE_EN),
      .CNG_EN      (CNG_EN),
      .IPNLMS_EN   (IPNLMS_EN),
      .FRAME_INIT  (FRAME_INIT),
      .QUANTUM_INIT(QUANTUM_INIT)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_rin_tdata  ({`SLEC_AXIS_W{1'b0}}),
      .s_axis_rin_tuser  ({`SLEC_TUSER_W{1'b0}}),
      .s_axis_rin_tlast  (1'b0),
      .s_axis_rin_tvalid (1'b0),
      .s_axis_rin_tready (s_axis_rin_tready),
      .s_axis_sin_tdata  ({`SLEC_AXIS_W{1'b0}}),
      .s_axis_sin_tuser  ({`SLEC_TUSER_W{1'b0}}),
      .s_axis_sin_tlast  (1'b0),
      .s_axis_sin_tvalid (1'b0),
      .s_axis_sin_tready (s_axis_sin_tready),
      .m_axis_sout_tdata (m_axis_sout_tdata),
      .m_axis_sout_tuser (m_axis_sout_tuser),
      .m_axis_sout_tlast (m_axis_sout_tlast),
      .m_axis_sout_tvalid(m_axis_sout_tvalid),
      .m_axis_sout_tready(1'b1),
      .s_apb_paddr       ({`SLEC_APB_ADDR_W{1'b0}}),
      .s_apb_psel        (1'b0),
      .s_apb_penable     (1'b0),
      .s_apb_pwrite      (1'b0),
      .s_apb_pwdata      (32'd0),
      .s_apb_pstrb       (4'd0),
      .s_apb_pprot       (3'd0),
      .s_apb_pready      (s_apb_pready),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pslverr     (s_apb_pslverr),
      .irq               (irq),
      .frame_tick        (frame_tick)
  );

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  // The image also holds the cocotb testbench, so this bench stays idle
  // unless +xcheck is given.
  initial begin
    clk = 1'b0;
    if ($test$plusargs("xcheck")) begin
      forever #1 clk = ~clk;
    end
  end

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------
  // Send-out data may be unknown while its valid is low, and read data while
  // pready is low.
  task check_outputs;
    begin
      if (^{s_axis_rin_tready, s_axis_sin_tready, m_axis_sout_tvalid, s_apb_pready,
            s_apb_pslverr, irq, frame_tick} === 1'bx) begin
        $display("FAIL cycle %0d: control output unknown (rin_tready %b sin_tready %b sout_tvalid %b pready %b pslverr %b irq %b frame_tick %b)",
                 cycle, s_axis_rin_tready, s_axis_sin_tready, m_axis_sout_tvalid,
                 s_apb_pready, s_apb_pslverr, irq, frame_tick);
        errors = errors + 1;
      end
      if (m_axis_sout_tvalid === 1'b1
          && ^{m_axis_sout_tdata, m_axis_sout_tuser, m_axis_sout_tlast} === 1'bx) begin
        $display("FAIL cycle %0d: send-out beat unknown", cycle);
        errors = errors + 1;
      end
      if (s_apb_pready === 1'b1 && ^s_apb_prdata === 1'bx) begin
        $display("FAIL cycle %0d: read data unknown", cycle);
        errors = errors + 1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    errors = 0;
    rst_n  = 1'b0;
    if ($test$plusargs("xcheck")) begin
      for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
        @(posedge clk);
      end
      rst_n = 1'b1;

      for (cycle = 0; cycle < INIT_CYCLES; cycle = cycle + 1) begin
        @(posedge clk);
      end

      for (cycle = INIT_CYCLES; cycle < INIT_CYCLES + CHECK_CYCLES; cycle = cycle + 1) begin
        @(negedge clk);
        check_outputs;
      end

      if (errors == 0) begin
        $display("PASS every control output known after reset");
      end else begin
        $display("FAIL %0d unknown outputs", errors);
      end
      $finish;
    end
  end

endmodule
