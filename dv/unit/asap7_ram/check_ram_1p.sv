// ============================================================================
// check_ram_1p.sv : random traffic on one one-port RAM shape
// ============================================================================
module check_ram_1p #(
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

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model        [DEPTH];

  // Inputs as the RAM acts on them
  logic              act_en;
  logic              act_we;
  logic [ADDR_W-1:0] act_addr;
  logic [ WIDTH-1:0] act_wdata;
  logic              staged_en;
  logic              staged_we;
  logic [ADDR_W-1:0] staged_addr;
  logic [ WIDTH-1:0] staged_wdata;

  assign act_en    = STAGE ? staged_en : en;
  assign act_we    = STAGE ? staged_we : we;
  assign act_addr  = STAGE ? staged_addr : addr;
  assign act_wdata = STAGE ? staged_wdata : wdata;
  logic [WIDTH-1:0] expected;
  logic             expected_valid;
  int               cycle;

  rbt_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .STAGE(STAGE)
  ) u_dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      word[bit_index] = 1'($urandom());
    end
    return word;
  endfunction

  initial begin
    en             = 1'b0;
    we             = 1'b0;
    addr           = '0;
    wdata          = '0;
    staged_en      = 1'b0;
    staged_we      = 1'b0;
    staged_addr    = '0;
    staged_wdata   = '0;
    expected       = '0;
    expected_valid = 1'b0;
    cycle          = 0;
    o_done         = 1'b0;
    o_errors       = 0;
  end

  // Model and check on the edge that the RAM samples, then new inputs.
  always @(posedge i_clk) begin
    if (expected_valid && rdata !== expected) begin
      $error("ram_1p %0dx%0d cycle %0d: read %h, expected %h", DEPTH, WIDTH, cycle, rdata,
             expected);
      o_errors <= o_errors + 1;
    end
    if (act_en && act_we) begin
      model[act_addr] <= act_wdata;
    end else if (act_en) begin
      expected       <= model[act_addr];
      expected_valid <= 1'b1;
    end
    staged_en    <= en;
    staged_we    <= we;
    staged_addr  <= addr;
    staged_wdata <= wdata;

    cycle <= cycle + 1;
    if (cycle < int'(DEPTH)) begin
      en    <= 1'b1;
      we    <= 1'b1;
      addr  <= ADDR_W'(cycle);
      wdata <= random_word();
    end else if (cycle < int'(DEPTH + CYCLES)) begin
      en    <= ($urandom_range(0, 9) < 8);
      we    <= $urandom_range(0, 1) == 1;
      addr  <= ADDR_W'($urandom_range(0, DEPTH - 1));
      wdata <= random_word();
    end else begin
      en     <= 1'b0;
      o_done <= 1'b1;
    end
  end

endmodule
