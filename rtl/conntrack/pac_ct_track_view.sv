// The view of the op at CT1: its rows and the stash after the commit of the op one ahead.
module pac_ct_track_view
  import pac_ct_pkg::*;
(
    // OP AT CT1, TERMS FROM CT0
    input  pac_ct_row_t         [           Ways-1:0]                  rows_ct1,
    input  logic                [     SlotsPerOp-1:0]                  slot_equal_ct1,
    input  logic                [     SlotsPerOp-1:0]                  slot_dead_ct1,
    input  logic                [     SlotsPerOp-1:0]                  slot_flushed_ct1,
    input  logic                                                       ahead_equal_ct1,
    input  logic                [           Ways-1:0]                  ahead_same_row_ct1,
    input  logic                [     StateCodes-1:0]                  fresh_expired_ct1,
    input  logic                                                       fresh_flushed_ct1,
    input  logic                                                       victim_equal_ct1,
    input  logic                                                       victim_dead_ct1,
    input  logic                                                       victim_flushed_ct1,
    input  pac_ct_stash_entry_t [   StashEntries-1:0]                  stash_track_entries_ct1,
    input  logic                [   StashEntries-1:0]                  stash_track_match_ct1,
    input  logic                [   StashEntries-1:0]                  stash_track_dead_ct1,
    input  logic                [   StashEntries-1:0]                  stash_track_flushed_ct1,
    // COMMIT OF THE OP AHEAD
    input  pac_ct_row_write_t   [           Ways-1:0]                  track_table_write_cc0,
    input  pac_ct_source_e      [           Ways-1:0][SlotsPerRow-1:0] slot_source_cc0,
    input  pac_ct_stash_write_t                                        track_stash_write_cc0,
    input  pac_ct_source_e                                             stash_source_cc0,
    input  logic                [StashIndexWidth-1:0]                  stash_index_cc0,
    // VIEW
    output pac_ct_row_t         [           Ways-1:0]                  view_rows_ct1,
    output logic                [     SlotsPerOp-1:0]                  view_slot_match_ct1,
    output logic                [     SlotsPerOp-1:0]                  view_slot_dead_ct1,
    output logic                [     SlotsPerOp-1:0]                  view_slot_flushed_ct1,
    output logic                [   StashEntries-1:0]                  view_stash_valid_ct1,
    output logic                [   StashEntries-1:0]                  view_stash_match_ct1,
    output logic                [   StashEntries-1:0]                  view_stash_dead_ct1,
    output logic                [   StashEntries-1:0]                  view_stash_flushed_ct1,
    output logic                [   StashEntries-1:0]                  view_stash_ahead_ct1
);

  // MOVED ENTRY
  // A slot that took a move's stash entry holds the entry this op searched at
  // that index, so its terms come from the stash.
  logic moved_dead_ct1;
  logic moved_flushed_ct1;

  assign moved_dead_ct1    = stash_track_dead_ct1[stash_index_cc0];
  assign moved_flushed_ct1 = stash_track_flushed_ct1[stash_index_cc0];

  // ROWS
  logic [Ways-1:0] ahead_row_ct1;

  for (genvar w = 0; w < Ways; w++) begin : g_way
    assign ahead_row_ct1[w] = track_table_write_cc0[w].valid && ahead_same_row_ct1[w];
    assign view_rows_ct1[w] = ahead_row_ct1[w] ? track_table_write_cc0[w].image : rows_ct1[w];

    for (genvar slot = 0; slot < SlotsPerRow; slot++) begin : g_slot
      localparam int S = w * SlotsPerRow + slot;
      logic           written_valid;
      pac_ct_state_e  written_state;
      pac_ct_source_e source;

      assign written_valid = track_table_write_cc0[w].image[slot].valid;
      assign written_state = track_table_write_cc0[w].image[slot].state;
      assign source        = slot_source_cc0[w][slot];

      always_comb begin
        view_slot_match_ct1[S]   = rows_ct1[w][slot].valid && slot_equal_ct1[S];
        view_slot_dead_ct1[S]    = slot_dead_ct1[S];
        view_slot_flushed_ct1[S] = slot_flushed_ct1[S];
        if (ahead_row_ct1[w]) begin
          case (source)
            SourceFresh: begin
              view_slot_match_ct1[S]   = written_valid && ahead_equal_ct1;
              view_slot_dead_ct1[S]    = fresh_flushed_ct1 || fresh_expired_ct1[written_state];
              view_slot_flushed_ct1[S] = fresh_flushed_ct1;
            end
            SourceMoved: begin
              view_slot_match_ct1[S]   = written_valid && ahead_equal_ct1;
              view_slot_dead_ct1[S]    = moved_dead_ct1;
              view_slot_flushed_ct1[S] = moved_flushed_ct1;
            end
            SourceEmpty: begin
              view_slot_match_ct1[S] = 1'b0;
            end
            default: begin
              view_slot_match_ct1[S] = written_valid && slot_equal_ct1[S];
            end
          endcase
        end
      end
    end
  end

  // STASH
  logic          written_stash_valid;
  pac_ct_state_e written_stash_state;

  assign written_stash_valid = track_stash_write_cc0.value.entry.valid;
  assign written_stash_state = track_stash_write_cc0.value.entry.state;

  always_comb begin
    for (int k = 0; k < StashEntries; k++) begin
      view_stash_ahead_ct1[k] = track_stash_write_cc0.valid
          && (track_stash_write_cc0.index == StashIndexWidth'(k));
      view_stash_valid_ct1[k] = stash_track_entries_ct1[k].entry.valid;
      view_stash_match_ct1[k] = stash_track_match_ct1[k];
      view_stash_dead_ct1[k] = stash_track_dead_ct1[k];
      view_stash_flushed_ct1[k] = stash_track_flushed_ct1[k];
      if (view_stash_ahead_ct1[k]) begin
        view_stash_valid_ct1[k] = written_stash_valid;
        case (stash_source_cc0)
          SourceFresh: begin
            view_stash_match_ct1[k]   = written_stash_valid && ahead_equal_ct1;
            view_stash_dead_ct1[k]    = fresh_flushed_ct1 || fresh_expired_ct1[written_stash_state];
            view_stash_flushed_ct1[k] = fresh_flushed_ct1;
          end
          SourceMoved: begin
            view_stash_match_ct1[k]   = written_stash_valid && victim_equal_ct1;
            view_stash_dead_ct1[k]    = victim_dead_ct1;
            view_stash_flushed_ct1[k] = victim_flushed_ct1;
          end
          default: begin
            view_stash_match_ct1[k] = 1'b0;
          end
        endcase
      end
    end
  end

endmodule
