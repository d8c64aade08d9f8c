// ============================================================================
// check_ram_1r1w.sv : random traffic on one one-read one-write RAM shape
// ============================================================================
module check_ram_1r1w #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 3000,
    parameter bit          STAGE  = 1'b0
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  logic [ WIDTH-1:0] model          [DEPTH];

  // Inputs as the RAM acts on them
  logic              act_wr_en;
  logic [ADDR_W-1:0] act_wr_addr;
  logic [ WIDTH-1:0] act_wr_data;
  logic              act_rd_en;
  logic [ADDR_W-1:0] act_rd_addr;
  logic              staged_wr_en;
  logic [ADDR_W-1:0] staged_wr_addr;
  logic [ WIDTH-1:0] staged_wr_data;
  logic              staged_rd_en;
  logic [ADDR_W-1:0] staged_rd_addr;

  assign act_wr_en   = STAGE ? staged_wr_en : wr_en;
  assign act_wr_addr = STAGE ? staged_wr_addr : wr_addr;
  assign act_wr_data = STAGE ? staged_wr_data : wr_data;
  assign act_rd_en   = STAGE ? staged_rd_en : rd_en;
  assign act_rd_addr = STAGE ? staged_rd_addr : rd_addr;
  logic [WIDTH-1:0] expected;
  logic             expected_valid;
  int               cycle;

  rbt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .STAGE(STAGE)
  ) u_dut (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      word[bit_index] = 1'($urandom());
    end
    return word;
  endfunction

  initial begin
    wr_en          = 1'b0;
    wr_addr        = '0;
    wr_data        = '0;
    rd_en          = 1'b0;
    rd_addr        = '0;
    staged_wr_en   = 1'b0;
    staged_wr_addr = '0;
    staged_wr_data = '0;
    staged_rd_en   = 1'b0;
    staged_rd_addr = '0;
    expected       = '0;
    expected_valid = 1'b0;
    cycle          = 0;
    o_done         = 1'b0;
    o_errors       = 0;
  end

  // A read of the word written at the same edge returns the old word.
  always @(posedge i_clk) begin : step
    logic [ADDR_W-1:0] next_wr_addr;

    if (expected_valid && rd_data !== expected) begin
      $error("ram_1r1w %0dx%0d cycle %0d: read %h, expected %h", DEPTH, WIDTH, cycle, rd_data,
             expected);
      o_errors <= o_errors + 1;
    end
    if (act_rd_en) begin
      expected       <= model[act_rd_addr];
      expected_valid <= 1'b1;
    end
    if (act_wr_en) begin
      model[act_wr_addr] <= act_wr_data;
    end
    staged_wr_en <= wr_en;
    staged_wr_addr <= wr_addr;
    staged_wr_data <= wr_data;
    staged_rd_en <= rd_en;
    staged_rd_addr <= rd_addr;

    cycle <= cycle + 1;
    if (cycle < int'(DEPTH)) begin
      wr_en   <= 1'b1;
      wr_addr <= ADDR_W'(cycle);
      wr_data <= random_word();
      rd_en   <= 1'b0;
    end else if (cycle < int'(DEPTH + CYCLES)) begin
      next_wr_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      wr_en   <= $urandom_range(0, 1) == 1;
      wr_addr <= next_wr_addr;
      wr_data <= random_word();
      rd_en   <= $urandom_range(0, 2) != 0;
      rd_addr <= ADDR_W'($urandom_range(0, DEPTH - 1));
      if ($urandom_range(0, 7) == 0) begin
        rd_addr <= next_wr_addr;
      end
    end else begin
      wr_en  <= 1'b0;
      rd_en  <= 1'b0;
      o_done <= 1'b1;
    end
  end

endmodule
