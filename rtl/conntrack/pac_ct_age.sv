// Expiry and flush state of one table entry as one op sees it.
module pac_ct_age
  import pac_ct_pkg::*;
(
    input  logic                                              entry_epoch,
    input  logic          [TenantWidth-1:0]                   entry_tenant,
    input  pac_ct_state_e                                     entry_state,
    input  logic          [ StampWidth-1:0]                   entry_stamp,
    input  logic          [ StampWidth-1:0]                   op_tick,
    input  logic          [    Tenants-1:0]                   op_epochs,
    input  logic          [     States-1:0][TimeoutWidth-1:0] regs_timeout,
    output logic                                              dead,
    output logic                                              flushed
);

  // TIMEOUT OF THE STATE
  // Codes without a timeout never occur in a valid entry and take 0.
  logic [StampWidth-1:0] timeout;

  always_comb begin
    timeout = '0;
    for (int s = 0; s < States; s++) begin
      if (entry_state == pac_ct_state_e'(s)) begin
        timeout = StampWidth'(regs_timeout[s]);
      end
    end
  end

  // IDLE TIME AND EPOCH
  logic [StampWidth-1:0] idle;

  assign idle    = op_tick - entry_stamp;
  assign flushed = entry_epoch != op_epochs[entry_tenant];
  assign dead    = flushed || (idle > timeout);

endmodule
