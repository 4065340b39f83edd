// APB4 protocol checks at the block's port
module uv_apb_checker (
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
  logic reset_seen;
  int unsigned cycles_since_reset;
  int unsigned errors;
  int unsigned notices;

  assign setup  = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign done   = access && pready_i;

  // Cycles since rst_ni rose; an access that starts within the first few may wait
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycles_since_reset <= 0;
    else if (cycles_since_reset < 1000) cycles_since_reset <= cycles_since_reset + 1;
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
  // APB4 allows PREADY and PSLVERR outside the access phase, so these only count
  apb_error_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_i |-> done)
  else if (notices++ == 0) $display("note: PSLVERR high outside the completing access phase");
  apb_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_i |-> access)
  else if (notices++ == 0) $display("note: PREADY high outside the access phase");
  apb_read_data_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done && !pwrite_i && !pslverr_i |-> !$isunknown(
      prdata_i
  ))
  else begin
    errors++;
    $display("FAIL APB: PRDATA unknown in a read");
  end
  apb_no_wait_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access && $past(
      setup
  ) && cycles_since_reset > 4 |-> pready_i)
  else begin
    errors++;
    $display("FAIL APB: wait state on an access long after reset");
  end

endmodule
