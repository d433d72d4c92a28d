module vn_formal_sim_harness #(
    parameter int unsigned COVERS = 1,
    parameter int unsigned CLOCKS = 1,
    parameter string NAME = ""
) (
    output logic clk_o,
    input logic rst_ni,
    input logic [COVERS-1:0] covers_i
);

  localparam int unsigned WATCHDOG = 2 * CLOCKS;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  assign clk_o = clk;

  // cover points
  int unsigned hits[COVERS];
  int unsigned clocks = 0;

  always @(posedge clk) begin
    if (rst_ni) begin
      clocks <= clocks + 1;
      for (int i = 0; i < COVERS; i++) begin
        if (covers_i[i]) begin
          hits[i] <= hits[i] + 1;
        end
      end
    end
  end

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "watchdog: %0d clocks", WATCHDOG);
  end

  // end of run
  function automatic int unsigned covers_missed();
    int unsigned missed = 0;
    for (int i = 0; i < COVERS; i++) begin
      $display("cover %0d reached %0d times", i, hits[i]);
      if (hits[i] == 0) begin
        missed++;
      end
    end
    return missed;
  endfunction

  task automatic finish(int unsigned missed);
    $display("clocks %0d covers %0d of %0d", clocks, COVERS - missed, COVERS);
    if (missed != 0) begin
      $error("%0d cover points not reached", missed);
    end else begin
      $display("PASS %s", NAME);
    end
    $finish;
  endtask

endmodule
