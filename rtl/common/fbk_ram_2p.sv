// Two-port RAM with one write and one read port. Arrays up to FLOP_MAX_BITS
// stay in flops, larger ones are tiled onto the register-file macro shape
// whose tiles, with their placement halos, take the least area. Read data
// appears one cycle after a read and holds until the next read.
module fbk_ram_2p #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  `include "fbk_assert.svh"

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned NUM_KINDS = 3;
  // Placement halo around every macro, in units of 10 nm
  localparam longint unsigned HALO = 200;

  // Macro shapes
  function automatic int unsigned kind_depth(input int unsigned kind);
    case (kind)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned kind_width(input int unsigned kind);
    case (kind)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  // Footprints from the platform LEF, in units of 10 nm
  function automatic longint unsigned kind_size_x(input int unsigned kind);
    case (kind)
      0: return 836;
      1: return 836;
      default: return 608;
    endcase
  endfunction

  function automatic longint unsigned kind_size_y(input int unsigned kind);
    case (kind)
      0: return 3360;
      1: return 2800;
      default: return 1680;
    endcase
  endfunction

  // Shape table for the choice
  function automatic fbk_ram_pkg::shape_table_t shape_table();
    fbk_ram_pkg::shape_table_t shapes;
    shapes = '0;
    for (int unsigned kind = 0; kind < NUM_KINDS; kind++) begin
      shapes[kind].depth  = kind_depth(kind);
      shapes[kind].width  = kind_width(kind);
      shapes[kind].size_x = 32'(kind_size_x(kind));
      shapes[kind].size_y = 32'(kind_size_y(kind));
    end
    return shapes;
  endfunction

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) mem_q[waddr_i] <= wdata_i;
      if (re_i) rdata_q <= mem_q[raddr_i];
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    localparam int unsigned KIND = fbk_ram_pkg::best_shape(
        shape_table(), NUM_KINDS, DEPTH, WIDTH, HALO
    );
    localparam int unsigned TILE_DEPTH = kind_depth(KIND);
    localparam int unsigned TILE_WIDTH = kind_width(KIND);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * TILE_WIDTH;

    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [ROW_W-1:0] wrow;
    logic [ROW_W-1:0] rrow;
    logic [PAD_W-1:0] wdata_pad;
    logic [PAD_W-1:0] tile_rdata[2**ROW_W];
    logic [ROW_W-1:0] rrow_q;

    assign wdata_pad = PAD_W'(wdata_i);

    if (ROWS > 1) begin : g_row
      assign tile_waddr = waddr_i[TILE_ADDR_W-1:0];
      assign tile_raddr = raddr_i[TILE_ADDR_W-1:0];
      assign wrow = waddr_i[ADDR_W-1:TILE_ADDR_W];
      assign rrow = raddr_i[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign tile_waddr = TILE_ADDR_W'(waddr_i);
      assign tile_raddr = TILE_ADDR_W'(raddr_i);
      assign wrow = '0;
      assign rrow = '0;
    end

    // Unused rows read as zero to keep the row mux a power of two
    for (genvar r = ROWS; r < 2 ** ROW_W; r++) begin : g_spare_rows
      assign tile_rdata[r] = '0;
    end

    // Tile array
    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      logic wen;
      logic ren;

      assign wen = we_i && (wrow == ROW_W'($unsigned(r)));
      assign ren = re_i && (rrow == ROW_W'($unsigned(r)));

      for (genvar c = 0; c < COLS; c++) begin : g_cols
        logic [TILE_WIDTH-1:0] wd;
        logic [TILE_WIDTH-1:0] rd;

        assign wd = wdata_pad[c*TILE_WIDTH+:TILE_WIDTH];
        assign tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = rd;

        case (KIND)
          0: begin : g_m
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .rclk     (clk_i),
                .wen_in   (wen),
                .ren_in   (ren),
                .waddr_in (tile_waddr),
                .raddr_in (tile_raddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rdata_out(rd)
            );
          end
          1: begin : g_m
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .rclk     (clk_i),
                .wen_in   (wen),
                .ren_in   (ren),
                .waddr_in (tile_waddr),
                .raddr_in (tile_raddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rdata_out(rd)
            );
          end
          default:
          begin : g_m
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .rclk     (clk_i),
                .wen_in   (wen),
                .ren_in   (ren),
                .waddr_in (tile_waddr),
                .raddr_in (tile_raddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rdata_out(rd)
            );
          end
        endcase
      end
    end

    // Read row
    always_ff @(posedge clk_i) begin
      if (re_i) rrow_q <= rrow;
    end

    assign rdata_o = tile_rdata[rrow_q][WIDTH-1:0];

  end

  `FBK_ASSERT(a_waddr_in_range, we_i |-> 32'(waddr_i) < DEPTH, clk_i, 1'b1)
  `FBK_ASSERT(a_raddr_in_range, re_i |-> 32'(raddr_i) < DEPTH, clk_i, 1'b1)
  `FBK_ASSERT(a_no_same_address, we_i && re_i |-> waddr_i != raddr_i, clk_i, 1'b1)

endmodule
