// FRER unit checker

module pgt_frer_chk (
    input logic clk,
    input logic rst_n,

    input logic         in_valid,
    input logic         in_ready,
    input logic [161:0] in_data,
    input logic         out_valid,
    input logic         out_ready,
    input logic [161:0] out_data,

    input logic frer_cmd_valid,
    input logic frer_cmd_done,
    input logic evt_frer_latent,
    input logic frer_busy,

    input logic [  2:0] frer_kind_s4,
    input logic [  7:0] frer_handle_s4,
    input logic [161:0] frer_record_s4,
    input logic [  7:0] frer_event_s4,
    input logic [  4:0] frer_length_s4
);

  // Flops start random, so no property holds before the first reset
  logic rst_n_seen;
  pgt_chk_arm u_arm (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(rst_n_seen)
  );

  `include "pgt_defs.vh"

  localparam longint SEQ_SPACE = 65536;

  // Fields that FRER may change in a commit record
  localparam logic [PGT_CMT_WIDTH-1:0] EDITED =
      ((PGT_CMT_WIDTH)'(16'hFFFF) << PGT_CMT_SEQ_LSB) |
      ((PGT_CMT_WIDTH)'(1) << PGT_CMT_SEQ_VALID) |
      ((PGT_CMT_WIDTH)'(3'h7) << PGT_CMT_STATUS_LSB);

  logic [PGT_CMT_WIDTH-1:0] accepted[$];
  int commands_open;

  // Shadow of the numbers passed per handle since its last reset. A position
  // counts every forward step of the window head, so distances never wrap.
  bit live[PGT_STREAMS];
  int epoch[PGT_STREAMS];
  logic [15:0] head_seq[PGT_STREAMS];
  longint head_position[PGT_STREAMS];
  longint passed_position[int];
  int passed_epoch[int];

  bit order_error;
  bit edit_error;
  bit duplicate_error;
  string order_text;
  string duplicate_text;

  wire pass_s4 = (frer_kind_s4 == PGT_FRER_KIND_COMMIT) && frer_event_s4[PGT_FRC_PASSED];
  wire reset_s4 = (frer_kind_s4 == PGT_FRER_KIND_CLEAR) || frer_event_s4[PGT_FRC_RESETS];
  wire [15:0] seq_s4 = frer_record_s4[PGT_CMT_SEQ_LSB+:PGT_SEQ_WIDTH];

  // Check each record against the one accepted in its place
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted.delete();
      order_error <= 1'b0;
      edit_error <= 1'b0;
    end else begin
      order_error <= 1'b0;
      edit_error <= 1'b0;
      if (out_valid && out_ready) begin
        logic [PGT_CMT_WIDTH-1:0] expected;
        logic [2:0] status_in;
        logic [2:0] status_out;
        if (accepted.size() == 0) begin
          order_error <= 1'b1;
          order_text = "record sent that was never accepted";
        end else begin
          expected = accepted.pop_front();
          status_in = expected[PGT_CMT_STATUS_LSB+:PGT_STATUS_WIDTH];
          status_out = out_data[PGT_CMT_STATUS_LSB+:PGT_STATUS_WIDTH];
          if ((expected & ~EDITED) !== (out_data & ~EDITED)) begin
            order_error <= 1'b1;
            order_text = $sformatf("record out of order or changed, port %0d first cell %0d",
                                   out_data[PGT_CMT_PORT_LSB+:PGT_PORT_WIDTH],
                                   out_data[PGT_CMT_FIRST_LSB+:PGT_CELL_WIDTH]);
          end else if ((status_in != status_out) &&
                       !((status_in == PGT_STATUS_OK) && (status_out == PGT_STATUS_FRER_DISCARD))) begin
            edit_error <= 1'b1;
            order_text = $sformatf("status changed from %0d to %0d", status_in, status_out);
          end else if ((status_in != PGT_STATUS_OK || !expected[PGT_CMT_STREAM_HIT]) &&
                       (expected !== out_data)) begin
            edit_error <= 1'b1;
            order_text = "bad-status or non-stream record was edited";
          end else if (out_data[PGT_CMT_SEQ_VALID] && !expected[PGT_CMT_SEQ_VALID] &&
                       (expected[PGT_CMT_RTAG] || status_out != PGT_STATUS_OK)) begin
            edit_error <= 1'b1;
            order_text = "number generated for a tagged or discarded frame";
          end
        end
      end
      if (in_valid && in_ready) accepted.push_back(in_data);
    end
  end

  // Judge every pass against the shadow, then record it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      duplicate_error <= 1'b0;
      for (int h = 0; h < PGT_STREAMS; h++) begin
        live[h] = 1'b0;
        epoch[h] = epoch[h] + 1;
      end
    end else begin
      duplicate_error <= 1'b0;
      if (reset_s4) begin
        live[frer_handle_s4] = 1'b0;
        epoch[frer_handle_s4] = epoch[frer_handle_s4] + 1;
      end

      // Forget earlier passes at a configuration write, because a longer
      // history can bring a passed number back into the window
      if (frer_kind_s4 == PGT_FRER_KIND_CONFIG) begin
        epoch[frer_handle_s4] = epoch[frer_handle_s4] + 1;
      end
      if (pass_s4) begin
        int h;
        int key;
        longint position;
        longint distance;
        h = int'(frer_handle_s4);
        key = h * int'(SEQ_SPACE) + int'(seq_s4);
        if (!live[h]) begin
          live[h] = 1'b1;
          head_seq[h] = seq_s4;
          position = head_position[h] + 2 * SEQ_SPACE;
          head_position[h] = position;
        end else begin
          distance = longint'($signed(16'(seq_s4 - head_seq[h])));
          if (passed_position.exists(key) && passed_epoch[key] == epoch[h] &&
              (head_position[h] - passed_position[key] < SEQ_SPACE - longint'(frer_length_s4))) begin
            duplicate_error <= 1'b1;
            duplicate_text = $sformatf("handle %0d passed number %0d twice within its window", h,
                                   seq_s4);
          end
          if (distance > 0) begin
            head_position[h] = head_position[h] + distance;
            head_seq[h] = seq_s4;
            position = head_position[h];
          end else begin
            position = head_position[h] + distance;
          end
        end
        passed_position[key] = position;
        passed_epoch[key] = epoch[h];
      end
    end
  end

  // Count commands against their answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commands_open <= 0;
    end else begin
      commands_open <= commands_open + int'(frer_cmd_valid) - int'(frer_cmd_done);
    end
  end

  // Handshake rules
  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      in_valid && !in_ready |=> in_valid && $stable(in_data))
  else $error("commit withdrawn or changed while in_ready was low");

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("FRER withdrew or changed a record while out_ready was low");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      !$isunknown({in_ready, out_valid, frer_cmd_done, evt_frer_latent, frer_busy}))
  else $error("X on a FRER control output");

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) !order_error)
  else $error("FRER order: %s", order_text);

  a_edit :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) !edit_error)
  else $error("FRER edit: %s", order_text);

  // Recovery never passes a number twice within its window
  a_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) !duplicate_error)
  else $error("FRER recovery: %s", duplicate_text);

  // Command answers and pending work
  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      frer_cmd_valid |-> commands_open == 0)
  else $error("FRER command issued while another was open");

  a_done_after_command :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      frer_cmd_done |-> commands_open == 1)
  else $error("FRER answered without an open command");

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      (out_valid || commands_open != 0 || frer_kind_s4 != PGT_FRER_KIND_IDLE) |-> frer_busy)
  else $error("FRER work in flight with frer_busy low");

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      in_valid && in_ready ##1 in_valid && in_ready && $stable(
      in_data[PGT_CMT_HANDLE_LSB+:PGT_STREAM_WIDTH]
  ));

  c_discard :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_n_seen)
      out_valid && out_ready &&
      out_data[PGT_CMT_STATUS_LSB+:PGT_STATUS_WIDTH] == PGT_STATUS_FRER_DISCARD);

endmodule

bind pgt_frer pgt_frer_chk u_frer_chk (.*);
