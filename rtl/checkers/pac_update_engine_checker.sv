// Assertions on the update engine.
module pac_update_engine_checker
  import pac_pkg::*;
#(
    parameter int BUCKET_ROWS = 4096,
    parameter int INDEX_DEPTH = 65536
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               update_tvalid,
    input logic                               update_tready,
    input logic         [UpdateDataWidth-1:0] update_tdata,
    input logic                               update_tlast,
    input logic                               update_tuser,
    input logic                               upd_sched_slot_request,
    input logic         [    TenantWidth-1:0] upd_sched_slot_tenant,
    input logic                               sched_upd_slot_grant_sc0,
    input logic                               upd_sched_control_valid,
    input pac_control_e                       upd_sched_control_kind,
    input logic         [    TenantWidth-1:0] upd_sched_control_tenant,
    input logic                               sched_upd_control_ready,
    input logic                               bm_upd_retire,
    input pac_update_t                        upd_command,
    input logic         [   RowDataWidth-1:0] upd_row_data,
    input logic         [        ErrBits-1:0] upd_regs_error,
    input logic                               command_valid_up1,
    input logic                               command_valid_up2,
    input logic                               command_drop_up2,
    input logic                               issue_load_up2,
    input logic         [                1:0] error_count_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SLOT TRACKING
  logic slot_in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_in_flight_q <= 1'b0;
    end else if (upd_sched_slot_request && sched_upd_slot_grant_sc0) begin
      slot_in_flight_q <= 1'b1;
    end else if (bm_upd_retire) begin
      slot_in_flight_q <= 1'b0;
    end
  end

  // A command is shown from the first issue after reset on
  logic issued_since_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_since_reset_q <= 1'b0;
    end else if (issue_load_up2) begin
      issued_since_reset_q <= 1'b1;
    end
  end

  // RESET
  a_ready_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !update_tready)
  else $error("update_tready high in reset");

  a_outputs_known :
  assert property (!$isunknown(
      {update_tready, upd_sched_slot_request, upd_sched_control_valid, upd_regs_error}
  ))
  else $error("update engine control output unknown");

  a_opcode_known :
  assert property (issued_since_reset_q |-> !$isunknown(upd_command.opcode))
  else $error("update opcode unknown after a command was issued");

  a_command_known :
  assert property (upd_sched_slot_request || slot_in_flight_q |-> !$isunknown(
      {upd_command, upd_row_data}
  ))
  else $error("slot command or row data unknown");

  // UPDATE STREAM, SOURCE RULES
  a_stream_held :
  assert property (update_tvalid && !update_tready |=> update_tvalid && $stable(
      {update_tdata, update_tlast, update_tuser}
  ))
  else $error("update stream beat changed while stalled");

  // SLOT REQUEST
  a_grant_needs_request :
  assert property (sched_upd_slot_grant_sc0 |-> upd_sched_slot_request)
  else $error("slot grant without a request");

  a_request_held :
  assert property (upd_sched_slot_request && !sched_upd_slot_grant_sc0 |=> upd_sched_slot_request
                   && $stable(
      upd_sched_slot_tenant
  ) && $stable(
      upd_command
  ) && $stable(
      upd_row_data
  ))
  else $error("slot request dropped or changed before its grant");

  a_one_slot_in_flight :
  assert property (slot_in_flight_q |-> !upd_sched_slot_request && !upd_sched_control_valid)
  else $error("new request while a slot is in flight");

  a_command_stable_in_flight :
  assert property (slot_in_flight_q |-> $stable(upd_command) && $stable(upd_row_data))
  else $error("update command changed between grant and retire");

  a_idle_opcode :
  assert property (issued_since_reset_q && !upd_sched_slot_request && !slot_in_flight_q
                   |-> upd_command.opcode == OpNone)
  else $error("opcode %0d shown with no slot command", upd_command.opcode);

  a_load_between_slots :
  assert property (issue_load_up2 |-> !upd_sched_slot_request && !upd_sched_control_valid
                   && (!slot_in_flight_q || bm_upd_retire))
  else $error("command loaded over a pending or flying slot");

  a_command_changes_on_load :
  assert property (issued_since_reset_q && !issue_load_up2 && !(slot_in_flight_q && bm_upd_retire)
                   |=> $stable(
      {upd_command, upd_row_data}
  ))
  else $error("update command changed without a load or a retire");

  a_retire_clears_opcode :
  assert property (slot_in_flight_q && bm_upd_retire && !issue_load_up2 |=>
                   upd_command.opcode == OpNone && $stable(
      {
        upd_command.tenant,
        upd_command.row,
        upd_command.bank_mask,
        upd_command.index_address,
        upd_command.index_entry,
        upd_command.spill_entry,
        upd_row_data
      }
  ))
  else $error("retire changed more of the command than its opcode");

  a_retire_needs_slot :
  assert property (bm_upd_retire |-> slot_in_flight_q)
  else $error("retire without an update slot in flight");

  a_slot_command_kind :
  assert property (upd_sched_slot_request |-> upd_command.opcode inside
                   {OpRowWrite, OpSlotWrite, OpIndexWrite, OpSpillWrite})
  else $error("slot request for opcode %0d", upd_command.opcode);

  a_slot_tenant :
  assert property (upd_sched_slot_request |-> upd_sched_slot_tenant == upd_command.tenant)
  else $error("slot tenant differs from the command tenant");

  a_row_in_range :
  assert property (upd_sched_slot_request && upd_command.opcode inside {OpRowWrite, OpSlotWrite}
                   |-> 32'(upd_command.row) < BUCKET_ROWS)
  else $error("row write beyond BUCKET_ROWS");

  a_index_in_range :
  assert property (upd_sched_slot_request && upd_command.opcode == OpIndexWrite
                   |-> 32'(upd_command.index_address) < INDEX_DEPTH)
  else $error("index write beyond INDEX_DEPTH");

  a_bank_mask :
  assert property (upd_sched_slot_request |->
                   (upd_command.opcode == OpRowWrite && upd_command.bank_mask == '1)
                   || (upd_command.opcode == OpSlotWrite
                       && $countones(
      upd_command.bank_mask
  ) == BanksPerSlot) ||
      (!(upd_command.opcode inside {OpRowWrite, OpSlotWrite}) && upd_command.bank_mask == '0))
  else $error("bank mask %b for opcode %0d", upd_command.bank_mask, upd_command.opcode);

  // CONTROL REQUEST
  a_control_held :
  assert property (upd_sched_control_valid && !sched_upd_control_ready |=> upd_sched_control_valid
                   && $stable(
      upd_sched_control_kind
  ) && $stable(
      upd_sched_control_tenant
  ))
  else $error("control request dropped or changed before it was taken");

  a_control_or_slot :
  assert property (!(upd_sched_control_valid && upd_sched_slot_request))
  else $error("control and slot requests together");

  // STAGING AND ERRORS
  a_one_staged_command :
  assert property (!(command_valid_up1 && command_valid_up2))
  else $error("two commands in the staging buffer");

  a_error_queue_bound :
  assert property (error_count_q <= 2'd2)
  else $error("error queue overflow");

  a_drop_finds_room :
  assert property (command_drop_up2 |-> error_count_q <= 2'd1)
  else $error("command dropped with the error queue full");

  a_no_lookup_error :
  assert property (!upd_regs_error[ErrLookup])
  else $error("update engine reported a lookup error");

endmodule

bind pac_update_engine pac_update_engine_checker #(
    .BUCKET_ROWS(BUCKET_ROWS),
    .INDEX_DEPTH(INDEX_DEPTH)
) u_checker (.*);
