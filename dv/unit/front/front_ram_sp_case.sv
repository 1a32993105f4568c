// Random reads and writes of one pac_ram_sp against an array model.
module front_ram_sp_case #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    parameter int OPERATIONS = 3000,
    parameter int STREAM = 0
) (
    input  logic clk,
    output logic done,
    output int   failures
);

  localparam int AddressWidth = $clog2(DEPTH);
  localparam int HotAddresses = 16;
  localparam int ChunkWidth = 32;
  localparam int Chunks = (WIDTH + ChunkWidth - 1) / ChunkWidth;

  // DUT
  logic                    enable;
  logic                    write;
  logic [AddressWidth-1:0] address;
  logic [       WIDTH-1:0] write_data;
  logic [       WIDTH-1:0] read_data;

  pac_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk       (clk),
      .enable    (enable),
      .write     (write),
      .address   (address),
      .write_data(write_data),
      .read_data (read_data)
  );

  // MODEL
  logic [WIDTH-1:0] model  [       DEPTH];
  bit               written[       DEPTH];
  int               hot    [HotAddresses];

  function automatic logic [WIDTH-1:0] random_word();
    logic [Chunks*ChunkWidth-1:0] bits;
    for (int chunk = 0; chunk < Chunks; chunk++) begin
      bits[chunk*ChunkWidth+:ChunkWidth] = $urandom();
    end
    return bits[WIDTH-1:0];
  endfunction

  function automatic int pick_address();
    if ($urandom_range(99) < 60) begin
      return hot[$urandom_range(HotAddresses-1)];
    end
    return int'($urandom_range(DEPTH - 1));
  endfunction

  // STIMULUS AND CHECK
  initial begin
    int               seed;
    bit               four_state;
    logic             probe;
    bit               check_pending;
    bit               expected_known;
    logic [WIDTH-1:0] expected;
    int               checked;
    int               unwritten;
    int               choice;
    int               target;

    done = 1'b0;
    failures = 0;
    enable = 1'b0;
    write = 1'b0;
    address = '0;
    write_data = '0;
    check_pending = 1'b0;
    expected_known = 1'b0;
    expected = '0;
    checked = 0;
    unwritten = 0;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed * 977 + STREAM);

    probe = 1'bx;
    four_state = $isunknown(probe);

    hot[0] = 0;
    hot[1] = DEPTH - 1;
    hot[2] = DEPTH / 2;
    hot[3] = DEPTH / 2 - 1;
    for (int index = 4; index < HotAddresses; index++) begin
      hot[index] = int'($urandom_range(DEPTH - 1));
    end

    for (int operation = 0; operation <= OPERATIONS; operation++) begin
      @(negedge clk);

      if (check_pending) begin
        if (expected_known) begin
          checked++;
          if (read_data !== expected) begin
            failures++;
            $error("ram_sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, read_data, expected);
          end
        end else begin
          unwritten++;
          if (four_state && !$isunknown(read_data)) begin
            failures++;
            $error("ram_sp %0dx%0d: unwritten word read as %h", DEPTH, WIDTH, read_data);
          end
        end
      end
      check_pending = 1'b0;

      choice = int'($urandom_range(99));
      target = pick_address();
      enable = 1'b0;
      write = 1'b0;
      address = AddressWidth'(target);
      write_data = random_word();
      if (operation < OPERATIONS && choice < 35) begin
        enable = 1'b1;
        write = 1'b1;
        model[target] = write_data;
        written[target] = 1'b1;
      end else if (operation < OPERATIONS && choice < 80) begin
        enable = 1'b1;
        check_pending = 1'b1;
        expected_known = written[target];
        expected = model[target];
      end
    end

    if (checked == 0 || (four_state && unwritten == 0)) begin
      failures++;
      $error("ram_sp %0dx%0d: too few reads checked (%0d known, %0d unwritten)", DEPTH, WIDTH,
             checked, unwritten);
    end
    $display("ram_sp %0dx%0d: %0d reads checked, %0d unwritten reads", DEPTH, WIDTH, checked,
             unwritten);
    done = 1'b1;
  end

endmodule
