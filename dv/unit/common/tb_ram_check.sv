// Checks mo_ram_sp or mo_ram_2p against a shadow array under random access.
module tb_ram_check #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    parameter bit TwoPort = 1'b0,
    parameter int ExpectMacro = -1,
    parameter int unsigned Salt = 0
) (
    input  logic        clk_i,
    input  int unsigned seed_i,
    output int unsigned errors_o,
    output int unsigned moved_o
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam bit UsesMacro = Width * Depth > mo_ram_pkg::FlopMaxBits;

  logic                 rd_req;
  logic [AddrWidth-1:0] rd_addr;
  logic [    Width-1:0] rd_data;
  logic                 wr_req;
  logic [AddrWidth-1:0] wr_addr;
  logic [    Width-1:0] wr_data;

  if (TwoPort) begin : gen_2p
    mo_ram_2p #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i    (clk_i),
        .rd_req_i (rd_req),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_data),
        .wr_req_i (wr_req),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data)
    );
  end else begin : gen_sp
    logic                 req;
    logic                 we;
    logic [AddrWidth-1:0] addr;

    // One port: a write takes the cycle and the read waits.
    assign req  = rd_req || wr_req;
    assign we   = wr_req;
    assign addr = wr_req ? wr_addr : rd_addr;

    mo_ram_sp #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wr_data),
        .rdata_o(rd_data)
    );
  end

  tb_rand::xorshift             rng;
  logic             [Width-1:0] shadow       [Depth];
  bit                           written      [Depth];
  bit                           pending;
  logic             [Width-1:0] pending_data;
  int unsigned                  hot_base;

  task automatic error(string what);
    errors_o++;
    if (errors_o < 10) begin
      $error("%m: %s", what);
    end
  endtask

  function automatic logic [Width-1:0] random_word();
    logic        [Width-1:0] word;
    int unsigned             chunk = 0;
    for (int unsigned i = 0; i < Width; i++) begin
      if (i % 32 == 0) chunk = rng.next();
      word[i] = chunk[i%32];
    end
    return word;
  endfunction

  // Half the accesses fall in a small window, so reads mostly find written rows.
  function automatic logic [AddrWidth-1:0] random_addr();
    if (rng.chance(50)) begin
      return AddrWidth'((hot_base + rng.next() % 8) % Depth);
    end
    return AddrWidth'(rng.next() % Depth);
  endfunction

  initial begin
    errors_o = 0;
    moved_o  = 0;
    pending  = 1'b0;
    rd_req   = 1'b0;
    wr_req   = 1'b0;
    rd_addr  = '0;
    wr_addr  = '0;
    wr_data  = '0;
    hot_base = 0;
    rng      = new(seed_i ^ (Salt * 32'hc2b2_ae35));
    for (int unsigned i = 0; i < Depth; i++) begin
      written[i] = 1'b0;
    end
    if (ExpectMacro >= 0 && UsesMacro) begin
      automatic
      int
      picked = TwoPort ? int'(mo_ram_pkg::pick_tp(
          Width, Depth
      )) : int'(mo_ram_pkg::pick_sp(
          Width, Depth
      ));
      if (picked != ExpectMacro) begin
        error($sformatf("picked macro %0d, expected %0d", picked, ExpectMacro));
      end
    end else if ((ExpectMacro >= 0) != UsesMacro) begin
      error("flip-flop or macro choice differs from the expected one");
    end
  end

  always @(posedge clk_i) begin
    automatic bit do_read = rd_req && (TwoPort || !wr_req);

    // Read data belongs to the request of the previous edge
    if (pending) begin
      if (rd_data !== pending_data) begin
        error($sformatf("read %h, expected %h", rd_data, pending_data));
      end
      moved_o <= moved_o + 1;
    end
    pending <= 1'b0;

    // A read sees the row as it was before a write in the same cycle
    if (do_read && written[rd_addr]) begin
      pending      <= 1'b1;
      pending_data <= shadow[rd_addr];
    end
    if (wr_req) begin
      shadow[wr_addr]  <= wr_data;
      written[wr_addr] <= 1'b1;
    end

    if (rng.chance(2)) hot_base <= rng.next() % Depth;
    rd_req  <= rng.chance(60);
    wr_req  <= rng.chance(40);
    rd_addr <= random_addr();
    wr_addr <= rng.chance(25) ? rd_addr : random_addr();
    wr_data <= random_word();
  end

endmodule
