// Next connection state for every present state and direction of one packet.
module pac_ct_track_tcp
  import pac_ct_pkg::*;
(
    input  logic                                tcp,
    input  pac_ct_class_e                       tcp_class,
    output pac_ct_state_e [StateCodes-1:0][1:0] next_state,  // [present][reply]
    output logic          [StateCodes-1:0][1:0] invalid
);

  typedef struct packed {
    logic          invalid;
    pac_ct_state_e state;
  } step_t;

  // TCP TABLE
  function automatic step_t tcp_step(pac_ct_state_e state, pac_ct_class_e packet_class,
                                     logic reply);
    step_t step;
    step.invalid = 1'b0;
    step.state   = state;
    case (packet_class)
      ClassRst: begin
        step.state = StateClose;
      end
      ClassSynAck: begin
        if (reply && (state == StateSynSent || state == StateSynRecv)) begin
          step.state = StateSynRecv;
        end else begin
          step.invalid = 1'b1;
        end
      end
      ClassSyn: begin
        if (!reply && (state == StateSynSent || state == StateTimeWait || state == StateClose)) begin
          step.state = StateSynSent;
        end else begin
          step.invalid = 1'b1;
        end
      end
      ClassFin: begin
        case (state)
          StateSynRecv: begin
            step.state   = StateFinWait;
            step.invalid = reply;
          end
          StateEstablished: step.state = reply ? StateCloseWait : StateFinWait;
          StateFinWait:     step.state = reply ? StateLastAck : StateFinWait;
          StateCloseWait:   step.state = reply ? StateCloseWait : StateLastAck;
          StateLastAck:     step.state = StateLastAck;
          StateTimeWait:    step.state = StateTimeWait;
          default:          step.invalid = 1'b1;
        endcase
      end
      ClassAck: begin
        case (state)
          StateSynRecv: begin
            step.state   = StateEstablished;
            step.invalid = reply;
          end
          StateEstablished: step.state = StateEstablished;
          StateFinWait:     step.state = StateFinWait;
          StateCloseWait:   step.state = StateCloseWait;
          StateLastAck:     step.state = StateTimeWait;
          StateTimeWait:    step.state = StateTimeWait;
          default:          step.invalid = 1'b1;
        endcase
      end
      default: begin
        step.invalid = 1'b1;
      end
    endcase
    return step;
  endfunction

  // OTHER PROTOCOLS
  function automatic step_t other_step(pac_ct_state_e state, logic reply);
    step_t step;
    step.invalid = 1'b0;
    step.state   = (state == StateUnreplied && reply) ? StateReplied : state;
    return step;
  endfunction

  // TABLE FOR EVERY PRESENT STATE
  // Codes outside the enumeration never occur in a valid entry. They are
  // INVALID for TCP and kept for other protocols, as state 15.
  always_comb begin
    for (int code = 0; code < StateCodes; code++) begin
      for (int reply = 0; reply < 2; reply++) begin
        step_t step;
        pac_ct_state_e present;
        present = (code < States) ? pac_ct_state_e'(code) : StateNone;
        if (!tcp) begin
          step = other_step(present, reply[0]);
        end else if (code <= int'(StateClose)) begin
          step = tcp_step(present, tcp_class, reply[0]);
        end else begin
          step.invalid = 1'b1;
          step.state   = present;
        end
        next_state[code][reply] = step.state;
        invalid[code][reply]    = step.invalid;
      end
    end
  end

endmodule
