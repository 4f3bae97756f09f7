// Start offer monitor

module pgt_offer_mon #(
    parameter integer XG = 0
) (
    input logic       clk,
    input logic       rst_n,
    input logic       start_valid,
    input logic       start_ready,
    input logic [2:0] start_class,
    input logic       start_path,
    input logic       abort,
    input logic       cfg_port_enable
);

  logic offer_waiting;
  logic abort_before;
  logic [2:0] waiting_class;
  int offer_age;

  string where;
  pgt_tb_pkg::offer_event_t event_seen;

  initial where = $sformatf("%m");

  // Log every cycle in which an offer waits for start_ready, and every offer dropped before it
  // was taken, while the port is enabled and was not aborting in the cycle before. The buffer
  // refuses a start on its registered copy of the abort, so an offer made in the first cycle
  // of an abort lapses, and that is not logged.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_waiting <= 1'b0;
      abort_before  <= 1'b1;
      waiting_class <= '0;
      offer_age <= 0;
    end else begin
      event_seen.cycle = pgt_tb_pkg::core_cycle;
      event_seen.xg = XG;
      event_seen.klass = int'(start_class);
      event_seen.where = where;
      if (start_valid === 1'b1 && start_ready === 1'b0 && abort_before === 1'b0 &&
          cfg_port_enable === 1'b1)
        pgt_tb_pkg::offer_waits.push_back(event_seen);
      if (offer_waiting && start_valid === 1'b0 && abort === 1'b0 && cfg_port_enable === 1'b1) begin
        event_seen.klass = int'(waiting_class);
        pgt_tb_pkg::offers_withdrawn.push_back(event_seen);
      end

      // Log every start taken with the cycle of its offer, which is the decision cycle
      event_seen.path = int'(start_path);
      event_seen.waited = offer_age;
      event_seen.at = $realtime;
      if (start_valid === 1'b1 && start_ready === 1'b1) begin
        event_seen.cycle = pgt_tb_pkg::core_cycle - longint'(offer_age);
        event_seen.klass = int'(start_class);
        pgt_tb_pkg::offers_taken.push_back(event_seen);
      end
      offer_waiting <= start_valid === 1'b1 && start_ready === 1'b0 && abort_before === 1'b0;
      abort_before  <= abort;
      waiting_class <= start_class;
      offer_age <= start_valid === 1'b1 && start_ready === 1'b0 ? offer_age + 1 : 0;
    end
  end

endmodule

bind pgt_egress_select pgt_offer_mon #(.XG(XG)) u_offer_mon (.*);
