// One-read one-write RAM

module bsl_ram_1r1w #(
  parameter int DEPTH = 64,
  parameter int WIDTH = 128
) (
  input  logic                     i_clk,
  input  logic                     i_we,
  input  logic [$clog2(DEPTH)-1:0] i_waddr,
  input  logic [WIDTH-1:0]         i_wdata,
  input  logic                     i_re,
  input  logic [$clog2(DEPTH)-1:0] i_raddr,
  output logic [WIDTH-1:0]         o_rdata
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int MACRO_W = 64;
  localparam int MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

`ifdef BSL_RAM_MACROS
  localparam bit USE_MACROS = (DEPTH * WIDTH > 4096);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macro
    logic [COLUMNS*MACRO_W-1:0]              wdata_wide;
    logic [BANKS-1:0][COLUMNS*MACRO_W-1:0]   rdata_bank;
    logic [BANK_W-1:0]                       write_bank;
    logic [BANK_W-1:0]                       read_bank;

    assign wdata_wide = {{(COLUMNS * MACRO_W - WIDTH){1'b0}}, i_wdata};

    if (BANKS > 1) begin : g_bank_select
      assign write_bank = i_waddr[ADDR_W-1:MACRO_ADDR_W];
      assign read_bank = i_raddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single_bank
      assign write_bank = '0;
      assign read_bank = '0;
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_DEPTH == 64) begin : g_64
          fakeregfile_64x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_re && (read_bank == BANK_W'(bank))),
            .raddr_in (i_raddr[MACRO_ADDR_W-1:0]),
            .rdata_out(rdata_bank[bank][column*MACRO_W+:MACRO_W]),
            .wen_in   (i_we && (write_bank == BANK_W'(bank))),
            .waddr_in (i_waddr[MACRO_ADDR_W-1:0]),
            .wdata_in (wdata_wide[column*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
          );
        end else begin : g_128
          fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_re && (read_bank == BANK_W'(bank))),
            .raddr_in (i_raddr[MACRO_ADDR_W-1:0]),
            .rdata_out(rdata_bank[bank][column*MACRO_W+:MACRO_W]),
            .wen_in   (i_we && (write_bank == BANK_W'(bank))),
            .waddr_in (i_waddr[MACRO_ADDR_W-1:0]),
            .wdata_in (wdata_wide[column*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
          );
        end
      end
    end

    if (BANKS > 1) begin : g_bank_out
      logic [BANK_W-1:0] read_bank_r;

      // Remember the bank read, for the output select
      always_ff @(posedge i_clk) begin
        if (i_re) begin
          read_bank_r <= read_bank;
        end
      end

      assign o_rdata = rdata_bank[read_bank_r][WIDTH-1:0];
    end else begin : g_single_out
      assign o_rdata = rdata_bank[0][WIDTH-1:0];
    end

  end else begin : g_flops
    // Storage holds no control state, so it has no reset. A read of the
    // address written in the same cycle returns the old data.
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        o_rdata <= mem[i_raddr];
      end
    end
  end

endmodule
