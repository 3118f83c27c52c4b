// Single-port RAM wrapper. Read data appears in the cycle after an enabled
// read. With OBL_SYNTH_MACROS the array is built from ASAP7 fakeram7_256x32
// macros, otherwise a behavioural model is used.

module obl_ram_sp #(
    parameter  int unsigned DEPTH  = 512,
    parameter  int unsigned WIDTH  = 88,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef OBL_SYNTH_MACROS

  // fakeram7_256x32 tiles the predictor way sets (512 x 88) in 2 x 3 macros,
  // the smallest area of the platform shapes. The macros have no write mask,
  // so a caller that changes one field must write back the whole word it read.
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_WIDTH = 32;
  localparam int unsigned MACRO_ADDR_W = 8;
  localparam int unsigned ROWS = DEPTH / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

  if (DEPTH % MACRO_DEPTH != 0 || DEPTH < MACRO_DEPTH) begin : g_shape_error
    $error("obl_ram_sp: DEPTH %0d is not a multiple of the fakeram7_256x32 depth", DEPTH);
  end

  logic [PADDED_W-1:0]               wdata_padded;
  logic [    ROWS-1:0][PADDED_W-1:0] row_rdata;
  logic [   ROW_W-1:0]               row_select;
  logic [   ROW_W-1:0]               row_read_q;

  assign wdata_padded = PADDED_W'(wdata_i);

  if (ROWS > 1) begin : g_row_select
    assign row_select = addr_i[ADDR_W-1:MACRO_ADDR_W];
  end else begin : g_one_row
    assign row_select = '0;
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic row_enable;
    assign row_enable = en_i && row_select == ROW_W'(row);

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (row_enable),
          .we_in  (we_i),
          .addr_in(addr_i[MACRO_ADDR_W-1:0]),
          .wd_in  (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      row_read_q <= row_select;
    end
  end

  assign rdata_o = row_rdata[row_read_q][WIDTH-1:0];

`else

  logic [WIDTH-1:0] memory_q[DEPTH];

  // A write also returns the old word, as the macro does.
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      rdata_o <= memory_q[addr_i];
      if (we_i) begin
        memory_q[addr_i] <= wdata_i;
      end
    end
  end

`endif

endmodule
