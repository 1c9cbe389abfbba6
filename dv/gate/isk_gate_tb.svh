// Gate-level test harness

localparam integer HALF_PERIOD = 5;
localparam integer DRIVE_DELAY = 1;
localparam integer SAMPLE_DELAY = 7;
localparam integer DRIVE_LAG = 2 * HALF_PERIOD - SAMPLE_DELAY + DRIVE_DELAY;

reg clk;
reg rst_n;
integer cycle;
integer dump_fd;
integer errors;
reg [31:0] random_reg;

initial begin
  clk = 1'b0;
  forever #HALF_PERIOD clk = ~clk;
end

// Step the stimulus generator
function [31:0] random_next;
  input [31:0] value;
  begin
    random_next = {value[30:0], 1'b0} ^ (value[31] ? 32'h04c1_1db7 : 32'h0);
  end
endfunction

// Open the per-cycle output dump
task open_dump;
  reg [1023:0] path;
  begin
    errors = 0;
    random_reg = 32'h1d87_2b41;
    if (!$value$plusargs("dump=%s", path)) begin
      $display("gate: FAIL: no +dump=<file> given");
      $finish;
    end
    dump_fd = $fopen(path, "w");
    if (dump_fd == 0) begin
      $display("gate: FAIL: cannot open %0s", path);
      $finish;
    end
  end
endtask

// Report an output that must be known after reset
task check_known;
  input [8*32-1:0] name;
  input known;
  begin
    if (!known) begin
      errors = errors + 1;
      $display("gate: FAIL: %0s is unknown after reset", name);
    end
  end
endtask

// Report a valid that must be low after reset
task check_low;
  input [8*32-1:0] name;
  input value;
  begin
    if (value !== 1'b0) begin
      errors = errors + 1;
      $display("gate: FAIL: %0s is %b after reset, not 0", name, value);
    end
  end
endtask

// Close the dump and give the verdict
task finish_test;
  begin
    $fclose(dump_fd);
    if (errors == 0) begin
      $display("gate: PASS: %0d cycles dumped, every checked output known after reset", cycle);
    end else begin
      $display("gate: FAIL: %0d errors", errors);
    end
    $finish;
  end
endtask
