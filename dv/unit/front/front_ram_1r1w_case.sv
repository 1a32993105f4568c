// Random reads and writes of one pac_ram_1r1w against an array model.
module front_ram_1r1w_case #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    parameter int OPERATIONS = 3000,
    parameter int STREAM = 0,
    parameter int READ_LATENCY = (DEPTH * WIDTH > 4096 && DEPTH > 128) ? 2 : 1
) (
    input  logic clk,
    output logic done,
    output int   failures
);

  localparam int AddressWidth = $clog2(DEPTH);
  localparam int ChunkWidth = 32;
  localparam int Chunks = (WIDTH + ChunkWidth - 1) / ChunkWidth;

  // DUT
  logic                    write_enable;
  logic [AddressWidth-1:0] write_address;
  logic [       WIDTH-1:0] write_data;
  logic                    read_enable;
  logic [AddressWidth-1:0] read_address;
  logic [       WIDTH-1:0] read_data;

  pac_ram_1r1w #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .READ_LATENCY(READ_LATENCY)
  ) u_ram (
      .clk          (clk),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (write_data),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data)
  );

  // MODEL
  logic [WIDTH-1:0] model       [DEPTH];
  bit               written     [DEPTH];
  int               written_list[    $];

  function automatic logic [WIDTH-1:0] random_word();
    logic [Chunks*ChunkWidth-1:0] bits;
    for (int chunk = 0; chunk < Chunks; chunk++) begin
      bits[chunk*ChunkWidth+:ChunkWidth] = $urandom();
    end
    return bits[WIDTH-1:0];
  endfunction

  // STIMULUS AND CHECK
  initial begin
    int               seed;
    bit               four_state;
    logic             probe;
    bit               check_pending [READ_LATENCY];
    bit               expected_known[READ_LATENCY];
    logic [WIDTH-1:0] expected      [READ_LATENCY];
    bit               holding;
    logic [WIDTH-1:0] held_data;
    int               checked;
    int               unwritten;
    int               held;
    int               read_target;
    int               write_target;
    bit               do_read;
    bit               do_write;

    done = 1'b0;
    failures = 0;
    write_enable = 1'b0;
    write_address = '0;
    write_data = '0;
    read_enable = 1'b0;
    read_address = '0;
    for (int stage = 0; stage < READ_LATENCY; stage++) begin
      check_pending[stage]  = 1'b0;
      expected_known[stage] = 1'b0;
      expected[stage]       = '0;
    end
    holding = 1'b0;
    held_data = '0;
    checked = 0;
    unwritten = 0;
    held = 0;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed * 977 + STREAM);

    probe = 1'bx;
    four_state = $isunknown(probe);

    for (int operation = 0; operation < OPERATIONS + READ_LATENCY; operation++) begin
      @(negedge clk);

      // The read issued READ_LATENCY cycles ago is due. In other cycles the
      // data of the last read must hold.
      if (check_pending[READ_LATENCY-1]) begin
        if (expected_known[READ_LATENCY-1]) begin
          checked++;
          if (read_data !== expected[READ_LATENCY-1]) begin
            failures++;
            $error("ram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, read_data,
                   expected[READ_LATENCY-1]);
          end
        end else begin
          unwritten++;
          if (four_state && !$isunknown(read_data)) begin
            failures++;
            $error("ram_1r1w %0dx%0d: unwritten word read as %h", DEPTH, WIDTH, read_data);
          end
        end
        holding   = 1'b1;
        held_data = read_data;
      end else if (holding) begin
        held++;
        if (read_data !== held_data) begin
          failures++;
          $error("ram_1r1w %0dx%0d: read data changed to %h without a read, held %h", DEPTH, WIDTH,
                 read_data, held_data);
        end
      end
      for (int stage = READ_LATENCY - 1; stage > 0; stage--) begin
        check_pending[stage]  = check_pending[stage-1];
        expected_known[stage] = expected_known[stage-1];
        expected[stage]       = expected[stage-1];
      end
      check_pending[0] = 1'b0;

      // Reads of the word written in the same cycle are left out, because
      // callers never issue them.
      do_write = operation < OPERATIONS && $urandom_range(99) < 40;
      do_read = operation < OPERATIONS && $urandom_range(99) < 55;
      // Half of the reads go to written words, which are few in a deep array.
      write_target = int'($urandom_range(DEPTH - 1));
      read_target = int'($urandom_range(DEPTH - 1));
      if (written_list.size() != 0 && $urandom_range(1) == 0) begin
        read_target = written_list[$urandom_range(written_list.size()-1)];
      end
      if (do_write && do_read && write_target == read_target) begin
        do_read = 1'b0;
      end

      read_enable  = do_read;
      read_address = AddressWidth'(read_target);
      if (do_read) begin
        check_pending[0]  = 1'b1;
        expected_known[0] = written[read_target];
        expected[0]       = model[read_target];
      end

      write_enable = do_write;
      write_address = AddressWidth'(write_target);
      write_data = random_word();
      if (do_write) begin
        if (!written[write_target]) written_list.push_back(write_target);
        model[write_target]   = write_data;
        written[write_target] = 1'b1;
      end
    end

    if (checked == 0 || held == 0 || (four_state && unwritten == 0)) begin
      failures++;
      $error("ram_1r1w %0dx%0d: too few reads checked (%0d known, %0d unwritten, %0d held)", DEPTH,
             WIDTH, checked, unwritten, held);
    end
    $display("ram_1r1w %0dx%0d, read latency %0d: %0d reads checked, %0d unwritten reads, %0d held",
             DEPTH, WIDTH, READ_LATENCY, checked, unwritten, held);
    done = 1'b1;
  end

endmodule
