// ============================================================================
// jj_ctl_arb.sv : CONTROL requests in order of arrival
// ============================================================================

module jj_ctl_arb
  import jj_pkg::*;
#(
    parameter  int unsigned SOURCES     = 8,
    localparam int unsigned SOURCE_BITS = $clog2(SOURCES)
) (
    input logic clk,
    input logic rst,
    input logic clear,

    // Sources: want is a level that drops in the cycle after done
    input  logic      [SOURCES-1:0]                   want,
    input  ctl_type_e [SOURCES-1:0]                   kind,
    input  logic      [SOURCES-1:0][CTL_ARG_BITS-1:0] arg,
    output logic      [SOURCES-1:0]                   done,

    // Request register towards the scheduler
    output logic                         req_valid,
    output ctl_type_e                    req_type,
    output logic      [CTL_ARG_BITS-1:0] req_arg,
    output logic                         req_again,
    input  logic                         req_ready
);

  // ==========================================================================
  // Arrival order
  // ==========================================================================
  // older[first][second] is set when source first arose before source
  // second. Requests that arise in the same cycle go in source order.

  logic [SOURCES-1:0]              want_q;
  logic [SOURCES-1:0]              waiting;
  logic [SOURCES-1:0]              rise;
  logic [SOURCES-1:0][SOURCES-1:0] older;

  // A stamped request that is still wanted queues again as a new one
  assign waiting = want_q & ~done;
  assign rise    = (want & ~want_q) | done;

  always_ff @(posedge clk) begin
    if (rst) begin
      want_q <= '0;
      older  <= '0;
    end else begin
      want_q <= want;
      for (int first = 0; first < SOURCES; first++) begin
        for (int second = 0; second < SOURCES; second++) begin
          if (first != second && rise[second]) begin
            older[first][second] <= waiting[first] || (rise[first] && first < second);
          end else if (first != second && rise[first]) begin
            older[first][second] <= !waiting[second];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Oldest request
  // ==========================================================================
  // A request is eligible from the cycle after it arose, once its order is
  // recorded.

  logic [SOURCE_BITS-1:0] req_source;
  logic [    SOURCES-1:0] eligible;
  logic                   pick_valid;
  logic [SOURCE_BITS-1:0] pick;

  assign eligible = want & want_q;

  always_comb begin
    pick_valid = 1'b0;
    pick       = '0;
    for (int source = SOURCES - 1; source >= 0; source--) begin
      logic blocked;
      blocked = 1'b0;
      for (int other = 0; other < SOURCES; other++) begin
        if (other != source && eligible[other] && older[other][source]) begin
          blocked = 1'b1;
        end
      end
      if (eligible[source] && !blocked) begin
        pick_valid = 1'b1;
        pick       = SOURCE_BITS'(source);
      end
    end
  end

  // ==========================================================================
  // Request register
  // ==========================================================================
  // A loaded request stays until it is stamped, even if its source no longer
  // wants it, because the scheduler may already hold it for the next take.

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      req_valid  <= 1'b0;
      req_type   <= CTL_NOP;
      req_arg    <= '0;
      req_source <= '0;
    end else if (req_valid && req_ready && !req_again) begin
      req_valid <= 1'b0;
    end else if (!req_valid && pick_valid) begin
      req_valid  <= 1'b1;
      req_type   <= kind[pick];
      req_arg    <= arg[pick];
      req_source <= pick;
    end
  end

  // ==========================================================================
  // IDLE_ACK repeat
  // ==========================================================================
  // An IDLE_ACK stays loaded through its stamp, so the scheduler can choose
  // it again for the very next header. The decision is registered from the
  // wants of the cycle before, because the scheduler reads it in the cycle
  // of the take. A drop therefore lets one more IDLE_ACK through, as for a
  // request loaded just before it. Any other want ends the repeat at the
  // next stamp, and the IDLE_ACK then queues behind it.

  logic [SOURCES-1:0] repeating;
  logic               repeat_alone;
  logic               held;

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      repeating[source] = kind[source] == CTL_IDLE_ACK;
    end
  end

  // One source wants, and it repeats
  assign repeat_alone = want != '0 && (want & (want - SOURCES'(1))) == '0 && (want & ~repeating) == '0;
  assign held = req_valid && !(req_ready && !req_again);

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      req_again <= 1'b0;
    end else if (held) begin
      req_again <= repeat_alone && want[req_source];
    end else begin
      req_again <= repeat_alone && !req_valid && (want & want_q) != '0;
    end
  end

  always_comb begin
    done = '0;
    if (req_valid && req_ready) begin
      done[req_source] = 1'b1;
    end
  end

endmodule
