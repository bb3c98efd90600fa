// ============================================================================
// tb_rom.svh : ROM macros and idle owners of one node
// ============================================================================
  localparam int R = SM_ROMS;

  // ==========================================================================
  // ROM nets
  // ==========================================================================
  logic [R-1:0]             rom_req;
  logic [R*SM_ADDR_W-1:0]   rom_addr;
  wire  [R-1:0]             rom_ready;
  wire  [R-1:0]             rom_rvalid;
  wire  [R*SM_DATA_W-1:0]   rom_rdata;
  wire  [R-1:0]             rom_mem_en;
  wire  [R*SM_ADDR_W-1:0]   rom_mem_addr;
  wire  [R*SM_DATA_W-1:0]   rom_mem_rdata;
  wire  [R-1:0]             rom_quiesce_req;
  wire  [R-1:0]             rom_quiesce_mode;
  logic [R-1:0]             rom_quiesce_ack;

  initial begin
    rom_req  = '0;
    rom_addr = '0;
  end

  // ==========================================================================
  // Macro models and quiesce acknowledgement
  // ==========================================================================
  // Every owner acknowledges three cycles after its request rises and drops
  // the acknowledgement in the cycle after the request falls.
  for (genvar r = 0; r < R; r++) begin : g_rom
    int ack_count;

    sm_tb_rom #(
        .ROM(r)
    ) u_rom (
        .clk      (clk),
        .mem_en   (rom_mem_en[r]),
        .mem_addr (rom_mem_addr[r*SM_ADDR_W +: SM_ADDR_W]),
        .mem_rdata(rom_mem_rdata[r*SM_DATA_W +: SM_DATA_W])
    );

    always @(posedge clk or negedge por_n) begin
      if (por_n !== 1'b1) begin
        rom_quiesce_ack[r] <= 1'b0;
        ack_count          <= 0;
      end else if (rom_quiesce_req[r] !== 1'b1) begin
        rom_quiesce_ack[r] <= 1'b0;
        ack_count          <= 0;
      end else if (ack_count < 3) ack_count <= ack_count + 1;
      else rom_quiesce_ack[r] <= 1'b1;
    end
  end
