// Reset synchronizer: asserts asynchronously, releases on the second clock edge.
module inu_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "inu_assert.svh"

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  // ASSERTIONS
  // The output is released only on the second edge at which the input was already high.
  `INU_ASSERT(release_two_edges_after_input, rst_no == ($past(rst_ni) && $past(rst_ni, 2)))
  `INU_ASSERT_KNOWN(output_known, rst_no)

endmodule
