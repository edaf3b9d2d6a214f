module fmp_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 72,
    parameter ADDR_W = 8
) (
    input wire clk,
    input wire enable,
    input wire write_enable,
    input wire [ADDR_W-1:0] addr,
    input wire [WIDTH-1:0] write_data,
    output wire [WIDTH-1:0] read_data
);

  localparam TOTAL_BITS = DEPTH * WIDTH;
  localparam FLOP_MAX_BITS = 4096;
  localparam [ADDR_W:0] DEPTH_LIMIT = DEPTH[ADDR_W:0];

  // macro tile geometry (fakeram7_256x32)
  localparam TILE_DEPTH = 256;
  localparam TILE_WIDTH = 32;
  localparam TILE_ADDR_W = 8;
  localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam BANKS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam BANK_W = (ADDR_W > TILE_ADDR_W) ? ADDR_W - TILE_ADDR_W : 1;
  localparam PADDED_WIDTH = COLUMNS * TILE_WIDTH;

  generate
    if (TOTAL_BITS <= FLOP_MAX_BITS) begin : g_flops

      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] read_data_reg;

      // an address past the end reads zero, so simulation and netlist agree
      always @(posedge clk) begin
        if (enable) begin
          if (write_enable) begin
            mem_reg[addr] <= write_data;
          end else begin
            read_data_reg <= ({1'b0, addr} < DEPTH_LIMIT) ? mem_reg[addr] : {WIDTH{1'b0}};
          end
        end
      end

      assign read_data = read_data_reg;

    end else begin : g_macros

      wire [TILE_ADDR_W-1:0] tile_addr;
      wire [PADDED_WIDTH-1:0] tile_write_data;
      wire [PADDED_WIDTH-1:0] bank_read_data[0:BANKS-1];
      wire [BANK_W-1:0] bank_select;
      /* verilator lint_off UNUSEDSIGNAL */
      // padding columns past WIDTH are never read
      wire [PADDED_WIDTH-1:0] selected_read_data;
      /* verilator lint_on UNUSEDSIGNAL */

      if (ADDR_W >= TILE_ADDR_W) begin : g_addr_full
        assign tile_addr = addr[TILE_ADDR_W-1:0];
      end else begin : g_addr_pad
        assign tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, addr};
      end

      if (ADDR_W > TILE_ADDR_W) begin : g_bank_field
        assign bank_select = addr[ADDR_W-1:TILE_ADDR_W];
      end else begin : g_bank_none
        assign bank_select = 1'b0;
      end

      if (PADDED_WIDTH > WIDTH) begin : g_data_pad
        assign tile_write_data = {{(PADDED_WIDTH - WIDTH) {1'b0}}, write_data};
      end else begin : g_data_full
        assign tile_write_data = write_data;
      end

      genvar bank;
      genvar column;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire bank_enable = enable && (bank_select == bank);
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          fakeram7_256x32 u_tile (
              .clk(clk),
              .ce_in(bank_enable),
              .we_in(write_enable),
              .addr_in(tile_addr),
              .wd_in(tile_write_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(bank_read_data[bank][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      if (BANKS > 1) begin : g_bank_mux
        reg [BANK_W-1:0] read_bank_reg;

        // bank of the last read selects the held output
        always @(posedge clk) begin
          if (enable && !write_enable) begin
            read_bank_reg <= bank_select;
          end
        end

        assign selected_read_data = bank_read_data[read_bank_reg];
      end else begin : g_bank_single
        assign selected_read_data = bank_read_data[0];
      end

      // the macro output is good only in the cycle after a read, so it is held here
      reg read_done_reg;
      reg [WIDTH-1:0] held_data_reg;

      always @(posedge clk) begin
        read_done_reg <= enable && !write_enable;
        if (read_done_reg) begin
          held_data_reg <= selected_read_data[WIDTH-1:0];
        end
      end

      assign read_data = read_done_reg ? selected_read_data[WIDTH-1:0] : held_data_reg;

    end
  endgenerate

endmodule
