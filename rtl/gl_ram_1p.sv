// One-port RAM wrapper without write mask, mapped to ASAP7 fakeram macros.
module gl_ram_1p #(
  parameter  int unsigned Rows  = 64,
  parameter  int unsigned Width = 64,
  localparam int unsigned AddrW = (Rows > 1) ? $clog2(Rows) : 1
) (
  input logic clk_i,
  // Only the macro read select and the assertions use the reset.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic rst_ni,
  /* verilator lint_on UNUSEDSIGNAL */

  input  logic             req_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

  // Arrays up to this size stay in flops.
  localparam int unsigned FlopBits = 4096;

`ifdef SYNTHESIS
  localparam bit Synthesis = 1'b1;
`else
  localparam bit Synthesis = 1'b0;
`endif
  localparam bit UseMacro = Synthesis && (Rows * Width > FlopBits);

  if (!UseMacro) begin : g_model

    // BEHAVIORAL ARRAY
    logic [Width-1:0] mem_q[Rows];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) mem_q[addr_i] <= wdata_i;
      if (req_i && !we_i) rdata_q <= mem_q[addr_i];
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro

    // MACRO SHAPE
    // Shallow arrays (tag rows) go side by side in 64x256 macros, deeper ones
    // are stacked from 128x64 or 256x64 macros.
    localparam int unsigned MacroRows = (Rows <= 64) ? 64 : (Rows <= 128) ? 128 : 256;
    localparam int unsigned MacroWidth = (Rows <= 64) ? 256 : 64;
    localparam int unsigned MacroAddrW = $clog2(MacroRows);
    localparam int unsigned NumCols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned NumStack = (Rows + MacroRows - 1) / MacroRows;
    localparam int unsigned StackW = (NumStack > 1) ? $clog2(NumStack) : 1;
    localparam int unsigned PadW = NumCols * MacroWidth;

    logic [      PadW-1:0] wdata_pad;
    logic [MacroAddrW-1:0] macro_addr;
    logic [    StackW-1:0] stack_sel;
    logic [      PadW-1:0] macro_rdata[NumStack];

    if (PadW > Width) begin : g_pad
      assign wdata_pad = {{(PadW - Width) {1'b0}}, wdata_i};
    end else begin : g_no_pad
      assign wdata_pad = wdata_i;
    end

    if (AddrW > MacroAddrW) begin : g_split
      assign macro_addr = addr_i[MacroAddrW-1:0];
      assign stack_sel  = addr_i[AddrW-1:MacroAddrW];
    end else if (AddrW == MacroAddrW) begin : g_whole
      assign macro_addr = addr_i;
      assign stack_sel  = '0;
    end else begin : g_narrow
      assign macro_addr = {{(MacroAddrW - AddrW) {1'b0}}, addr_i};
      assign stack_sel  = '0;
    end

    // MACRO TILES
    for (genvar s = 0; s < NumStack; s++) begin : g_stack
      logic enable;

      assign enable = req_i & (stack_sel == StackW'(s));

      for (genvar c = 0; c < NumCols; c++) begin : g_col
        if (MacroRows == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (enable),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out (macro_rdata[s][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroRows == 128) begin : g_128x64
          fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (enable),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out (macro_rdata[s][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_256x64
          fakeram_256x64 u_macro (
            .clk    (clk_i),
            .ce_in  (enable),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
            .rd_out (macro_rdata[s][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // READ SELECT AND HOLD
    // The macro output is undefined after a write or an idle cycle, so the
    // last read is held in a register to keep rdata_o stable until the next read.
    logic              read_q;
    logic [StackW-1:0] stack_q;
    logic [ Width-1:0] fresh;
    logic [ Width-1:0] hold_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q  <= 1'b0;
        stack_q <= '0;
      end else begin
        read_q <= req_i & ~we_i;
        if (req_i && !we_i) stack_q <= stack_sel;
      end
    end

    assign fresh = macro_rdata[stack_q][Width-1:0];

    always_ff @(posedge clk_i) begin
      if (read_q) hold_q <= fresh;
    end

    assign rdata_o = read_q ? fresh : hold_q;

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  a_addr_range :
  assert property (disable iff (!rst_ni) req_i |-> int'(addr_i) < int'(Rows));

  a_known :
  assert property (disable iff (!rst_ni) !$isunknown(req_i));

  a_known_access :
  assert property (disable iff (!rst_ni) req_i |-> !$isunknown({we_i, addr_i}));
`endif

endmodule
