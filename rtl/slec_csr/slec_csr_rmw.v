// =============================================================================
// slec_csr_rmw.v
// Read-modify-write pipeline on a single-port RAM
// =============================================================================

module slec_csr_rmw #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 512,
    parameter OP_W   = 8,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              init_valid,
    input  wire [ADDR_W-1:0] init_addr,
    output wire              issue_slot,
    input  wire              issue_valid,
    input  wire [ADDR_W-1:0] issue_addr,
    input  wire [  OP_W-1:0] issue_op,
    input  wire              issue_write,
    output wire              stage_valid,
    output wire [  OP_W-1:0] stage_op,
    output wire [ WIDTH-1:0] stage_data,
    input  wire [ WIDTH-1:0] update_data
);

  // -------------------------------------------------------------------------
  // Issue phase
  // -------------------------------------------------------------------------
  // Reads go out on even cycles and write-backs three cycles later on odd
  // cycles, so the single port never sees both in one cycle.
  reg phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 1'b0;
    end else begin
      phase_reg <= !phase_reg;
    end
  end

  assign issue_slot = !phase_reg && !init_valid;

  wire              issue = issue_valid && issue_slot;

  // -------------------------------------------------------------------------
  // Pipeline
  // -------------------------------------------------------------------------
  reg               read_valid_reg;
  reg               read_write_reg;
  reg  [  OP_W-1:0] read_op_reg;
  reg  [ADDR_W-1:0] read_addr_reg;
  reg               hold_valid_reg;
  reg               hold_write_reg;
  reg  [  OP_W-1:0] hold_op_reg;
  reg  [ADDR_W-1:0] hold_addr_reg;
  reg  [ WIDTH-1:0] hold_data_reg;
  reg               write_valid_reg;
  reg  [ADDR_W-1:0] write_addr_reg;
  reg  [ WIDTH-1:0] write_data_reg;
  reg               last_valid_reg;
  reg  [ADDR_W-1:0] last_addr_reg;
  reg  [ WIDTH-1:0] last_data_reg;

  wire [ WIDTH-1:0] ram_rdata;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg  <= 1'b0;
      hold_valid_reg  <= 1'b0;
      write_valid_reg <= 1'b0;
      last_valid_reg  <= 1'b0;
    end else begin
      read_valid_reg  <= issue;
      hold_valid_reg  <= read_valid_reg;
      write_valid_reg <= hold_valid_reg && hold_write_reg;
      if (init_valid) begin
        last_valid_reg <= 1'b0;
      end else if (write_valid_reg) begin
        last_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    read_write_reg <= issue_write;
    read_op_reg    <= issue_op;
    read_addr_reg  <= issue_addr;
    hold_write_reg <= read_write_reg;
    hold_op_reg    <= read_op_reg;
    hold_addr_reg  <= read_addr_reg;
    hold_data_reg  <= ram_rdata;
    write_addr_reg <= hold_addr_reg;
    write_data_reg <= update_data;
    if (write_valid_reg) begin
      last_addr_reg <= write_addr_reg;
      last_data_reg <= write_data_reg;
    end
  end

  // The previous operation writes one cycle after this one reads
  wire forward = last_valid_reg && (last_addr_reg == hold_addr_reg);

  assign stage_valid = hold_valid_reg;
  assign stage_op    = hold_op_reg;
  assign stage_data  = forward ? last_data_reg : hold_data_reg;

  // -------------------------------------------------------------------------
  // RAM
  // -------------------------------------------------------------------------
  reg [ADDR_W-1:0] ram_addr;

  always @(*) begin
    if (init_valid) begin
      ram_addr = init_addr;
    end else if (write_valid_reg) begin
      ram_addr = write_addr_reg;
    end else begin
      ram_addr = issue_addr;
    end
  end

  slec_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .ce   (init_valid || write_valid_reg || issue),
      .we   (init_valid || write_valid_reg),
      .addr (ram_addr),
      .wdata(init_valid ? {WIDTH{1'b0}} : write_data_reg),
      .rdata(ram_rdata)
  );

endmodule
