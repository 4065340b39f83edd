// APB4 protocol checks at the block's port
module uv_apb_checker #(
    parameter int unsigned WaitStates = uv_tb_pkg::ApbWaitStates
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [11:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic [ 3:0] pstrb_i,
    input logic [31:0] prdata_i,
    input logic        pready_i,
    input logic        pslverr_i
);

  logic setup;
  logic access;
  logic done;
  logic done_q;
  logic internal_reset;
  int unsigned rise_edges;
  int unsigned access_cycles;
  int unsigned errors;
  int unsigned transfers;
  int unsigned back_to_back;

  assign setup  = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign done   = access && pready_i;

  // The block releases its internal reset on the second rising edge after
  // rst_ni rises. Until then an access waits without counting wait states.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rise_edges <= 0;
    else if (rise_edges < 2) rise_edges <= rise_edges + 1;
  end
  assign internal_reset = rise_edges < 2;

  // Access cycles out of reset before the current one in this access phase
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) access_cycles <= 0;
    else if (access && !pready_i && !internal_reset) access_cycles <= access_cycles + 1;
    else if (!access || pready_i) access_cycles <= 0;
  end

  // Completed transfers, and those whose setup phase came right after the last one
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) done_q <= 1'b0;
    else begin
      done_q <= done;
      if (done) transfers++;
      if (setup && done_q) back_to_back++;
    end
  end

  // Requester side
  apb_enable_needs_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i)
  else begin
    errors++;
    $display("FAIL APB: PENABLE without PSEL");
  end
  apb_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> access)
  else begin
    errors++;
    $display("FAIL APB: setup phase not followed by access phase");
  end
  apb_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access && !$past(
      psel_i && !penable_i
  ) |-> $past(
      access && !pready_i
  ))
  else begin
    errors++;
    $display("FAIL APB: access phase without setup phase");
  end
  apb_enable_falls :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done |=> !penable_i)
  else begin
    errors++;
    $display("FAIL APB: PENABLE still high after a completed transfer");
  end
  apb_stable_in_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access && !pready_i |=> access && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  ))
  else begin
    errors++;
    $display("FAIL APB: request changed during a wait state");
  end
  apb_address_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  ))
  else begin
    errors++;
    $display("FAIL APB: request changed between setup and access");
  end

  // Completer side
  apb_ready_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      pready_i
  ) && !$isunknown(
      pslverr_i
  ))
  else begin
    errors++;
    $display("FAIL APB: PREADY or PSLVERR unknown");
  end
  apb_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni || internal_reset |-> pready_i === 1'b0)
  else begin
    errors++;
    $display("FAIL APB: PREADY not low in reset");
  end
  apb_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_i |-> access)
  else begin
    errors++;
    $display("FAIL APB: PREADY high outside the access phase");
  end
  apb_ready_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done |-> access_cycles == WaitStates)
  else begin
    errors++;
    $display("FAIL APB: PREADY after %0d wait states, expected %0d", access_cycles, WaitStates);
  end
  apb_ready_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && access_cycles >= WaitStates |-> pready_i)
  else begin
    errors++;
    $display("FAIL APB: PREADY low after %0d wait states", access_cycles);
  end
  apb_error_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_i |-> done)
  else begin
    errors++;
    $display("FAIL APB: PSLVERR high outside the completing access cycle");
  end
  apb_read_data_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done && !pwrite_i) |-> prdata_i == 0)
  else begin
    errors++;
    $display("FAIL APB: PRDATA %h outside the completing cycle of a read", prdata_i);
  end
  apb_read_data_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done && !pwrite_i |-> !$isunknown(
      prdata_i
  ))
  else begin
    errors++;
    $display("FAIL APB: PRDATA unknown in a read");
  end

endmodule
