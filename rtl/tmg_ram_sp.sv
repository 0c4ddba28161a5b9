module tmg_ram_sp #(
    parameter  int DEPTH   = 256,
    parameter  int WIDTH   = 128,
    parameter  int SLICE_W = WIDTH,
    localparam int ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int SLICES  = WIDTH / SLICE_W
) (
    input  logic              clk,
    input  logic              en,
    input  logic [SLICES-1:0] we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // macro shapes, deepest and widest first
  localparam int WIDE_DEPTH = 256;
  localparam int WIDE_WIDTH = 128;
  localparam int NARROW_DEPTH = 128;
  localparam int NARROW_WIDTH = 64;
  localparam bit WIDE_FITS = (SLICE_W % WIDE_WIDTH == 0) && (DEPTH % WIDE_DEPTH == 0);
  localparam bit NARROW_FITS = (SLICE_W % NARROW_WIDTH == 0) && (DEPTH % NARROW_DEPTH == 0);

`ifdef TMG_SYNTH_MACROS
  // arrays above this size are macros in synthesis
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACROS = DEPTH * WIDTH > FLOP_MAX_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  localparam int MACRO_DEPTH = WIDE_FITS ? WIDE_DEPTH : NARROW_DEPTH;
  localparam int MACRO_WIDTH = WIDE_FITS ? WIDE_WIDTH : NARROW_WIDTH;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = WIDTH / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (WIDTH % SLICE_W != 0) begin : g_bad_slice
    $error("tmg_ram_sp: WIDTH %0d is not a multiple of SLICE_W %0d", WIDTH, SLICE_W);
  end

  if (!USE_MACROS) begin : g_flops
    logic mem_clk;

    // the array takes a clock only in cycles with an access
    tmg_clk_gate u_gate_mem (
        .clk    (clk),
        .en     (en),
        .test_en(1'b0),
        .gclk   (mem_clk)
    );

    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      logic [SLICE_W-1:0] mem[DEPTH];
      logic [SLICE_W-1:0] rdata_q;

      always_ff @(posedge mem_clk) begin
        if (en && we[slice]) begin
          mem[addr] <= wdata[slice*SLICE_W+:SLICE_W];
        end
      end

      always_ff @(posedge mem_clk) begin
        if (en) begin
          rdata_q <= mem[addr];
        end
      end

      assign rdata[slice*SLICE_W+:SLICE_W] = rdata_q;
    end
  end else begin : g_macros
    if (!WIDE_FITS && !NARROW_FITS) begin : g_no_shape
      $error("tmg_ram_sp: no macro tiles DEPTH %0d x SLICE_W %0d", DEPTH, SLICE_W);
    end

    logic [WIDTH-1:0] row_rdata  [ROWS];
    logic [ROW_W-1:0] row_select;

    // row select
    if (ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] row_select_q;

      assign row_select = addr[ADDR_W-1:MACRO_ADDR_W];

      always_ff @(posedge clk) begin
        if (en) begin
          row_select_q <= row_select;
        end
      end

      assign rdata = row_rdata[row_select_q];
    end else begin : g_one_row
      assign row_select = '0;
      assign rdata = row_rdata[0];
    end

    // macro array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      localparam logic [ROW_W-1:0] ROW_INDEX = ROW_W'(row);
      logic row_en;
      logic row_clk;

      assign row_en = en && (row_select == ROW_INDEX);

      // a macro draws clock energy at every edge, so each row is clocked only when accessed
      tmg_clk_gate u_gate_row (
          .clk    (clk),
          .en     (row_en),
          .test_en(1'b0),
          .gclk   (row_clk)
      );

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        localparam int SLICE = column * MACRO_WIDTH / SLICE_W;

        if (WIDE_FITS) begin : g_wide
          fakeram_256x128 u_macro (
              .clk    (row_clk),
              .ce_in  (row_en),
              .we_in  (we[SLICE]),
              .addr_in(addr[MACRO_ADDR_W-1:0]),
              .wd_in  (wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_narrow
          fakeram7_128x64 u_macro (
              .clk    (row_clk),
              .ce_in  (row_en),
              .we_in  (we[SLICE]),
              .addr_in(addr[MACRO_ADDR_W-1:0]),
              .wd_in  (wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end

endmodule
