// ============================================================================
// jj_rx_unpack.sv : Released flits to RX stream beats
// ============================================================================

module jj_rx_unpack
  import jj_pkg::*;
#(
    parameter int unsigned CLASSES = 4
) (
    input logic clk,
    input logic rst,

    // Link state from the power manager
    input logic link_down,

    // Released flit payloads from the reorder buffer
    jj_payload_if.dst flit,

    // RX stream
    output logic [ BEAT_BITS-1:0] rx_tdata,
    output logic [BEAT_SLOTS-1:0] rx_tkeep,
    output logic [BEAT_SLOTS-1:0] rx_tsop,
    output logic [          31:0] rx_tclass,
    output logic                  rx_tabort,
    output logic                  rx_tvalid,
    input  logic                  rx_tready,

    // Credits of the packets started in the beat taken in this cycle
    output logic [CLASSES-1:0][8:0] rx_delivered,

    // Invalid descriptor in a released flit, held until link-down or reset
    output logic desc_error
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned END_BITS = 9;
  localparam int unsigned FLIT_STARTS = 4;
  localparam int unsigned SUM_BITS = 9;
  localparam int unsigned DESC_CLASS_LSB = 8;

  typedef logic [END_BITS-1:0] end_t;
  typedef logic [FLIT_SLOTS:0] next_t;

  // Class and credits of the packet started by one chain step
  typedef struct packed {
    logic       taken;
    logic [1:0] cls;
    logic [6:0] credits;
  } step_t;

  // Parsed beat between the parse stage, the output register and the skid
  typedef struct packed {
    logic                             cut;
    logic [BEAT_SLOTS-1:0]            keep;
    logic [BEAT_SLOTS-1:0]            sop;
    logic [31:0]                      cls;
    logic [CLASSES-1:0][SUM_BITS-1:0] credits;
    beat_t                            data;
  } beat_info_t;

  // ==========================================================================
  // Pipeline control
  // ==========================================================================
  // The pipeline moves as a whole while the skid register is empty, so the
  // ready towards the reorder buffer comes from flops only.

  logic     flush;
  logic     skid_valid;
  logic     abort_pending;
  logic     advance;
  logic     s1_valid;
  payload_t s1_payload;
  logic     s2_valid;
  payload_t s2_payload;

  assign flush      = rst || link_down;
  assign advance    = !skid_valid && !abort_pending;
  assign flit.ready = advance && !flush;

  // ==========================================================================
  // Stage 1: flit register
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (flush) begin
      s1_valid <= 1'b0;
    end else if (advance) begin
      s1_valid <= flit.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && flit.valid) begin
      s1_payload <= flit.payload;
    end
  end

  // ==========================================================================
  // Stage 2: descriptor fields of every slot
  // ==========================================================================
  // The end of every slot's packet is kept as a one-hot successor over the
  // flit's slots (bit FLIT_SLOTS set when it lies past the flit) and as the
  // count left for the next flit, so each chain step is a single AND-OR.

  next_t                  slot_next[FLIT_SLOTS];
  end_t                   slot_rest[FLIT_SLOTS];
  logic  [FLIT_SLOTS-1:0] slot_pad;
  logic  [FLIT_SLOTS-1:0] slot_bad;
  next_t                  s2_next  [FLIT_SLOTS];
  end_t                   s2_rest  [FLIT_SLOTS];
  logic  [FLIT_SLOTS-1:0] s2_pad;
  logic  [FLIT_SLOTS-1:0] s2_bad;

  always_comb begin
    for (int s = 0; s < FLIT_SLOTS; s++) begin
      desc_t desc;
      end_t  slot_end;
      desc         = desc_t'(s1_payload[s*SLOT_BITS+:DESC_BITS]);
      slot_end     = END_BITS'(s) + END_BITS'(desc.len_m1) + END_BITS'(1);
      slot_rest[s] = slot_end - END_BITS'(FLIT_SLOTS);
      slot_next[s] = '0;
      for (int p = 0; p < FLIT_SLOTS; p++) begin
        slot_next[s][p] = slot_end == END_BITS'(p);
      end
      slot_next[s][FLIT_SLOTS] = slot_end >= END_BITS'(FLIT_SLOTS);
      slot_pad[s] = desc_is_pad(desc);
      slot_bad[s] = !slot_pad[s] && !desc_is_valid(desc, CLASSES);
    end
  end

  always_ff @(posedge clk) begin
    if (flush) begin
      s2_valid <= 1'b0;
    end else if (advance) begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && s1_valid) begin
      s2_payload <= s1_payload;
      s2_next    <= slot_next;
      s2_rest    <= slot_rest;
      s2_pad     <= slot_pad;
      s2_bad     <= slot_bad;
    end
  end

  // ==========================================================================
  // Descriptor chain
  // ==========================================================================
  // Up to four descriptors per flit, each found from the end of the one
  // before. Packets are at least four slots, so the fifth position is always
  // past the flit. Each step selects the class and credits of its own start,
  // so every class sum adds four values and not one per slot.

  end_t                        remain;
  logic                        stopped;
  logic                        remain_past;
  logic       [FLIT_SLOTS-1:0] position    [FLIT_STARTS+1];
  logic       [FLIT_SLOTS-1:0] start       [  FLIT_STARTS];
  logic       [FLIT_SLOTS-1:0] starts;
  logic       [FLIT_SLOTS-1:0] ends;
  logic                        cut_below;
  logic                        chain_bad;
  end_t                        remain_next;
  beat_info_t                  parsed;
  step_t                       parsed_step [  FLIT_STARTS];

  assign remain_past = remain >= END_BITS'(FLIT_SLOTS);

  always_comb begin
    for (int s = 0; s < FLIT_SLOTS; s++) begin
      position[0][s] = !remain_past && remain == END_BITS'(s);
    end
    remain_next = remain_past ? remain - END_BITS'(FLIT_SLOTS) : '0;
    ends        = '0;

    // Chain steps
    for (int j = 0; j < FLIT_STARTS; j++) begin
      start[j] = position[j] & ~s2_pad & ~s2_bad;
      ends |= position[j] & (s2_pad | s2_bad);
      position[j+1]  = '0;
      parsed_step[j] = '0;
      for (int s = 0; s < FLIT_SLOTS; s++) begin
        if (start[j][s]) begin
          position[j+1] |= s2_next[s][FLIT_SLOTS-1:0];
          parsed_step[j].taken |= 1'b1;
          parsed_step[j].cls |= s2_payload[s*SLOT_BITS+DESC_CLASS_LSB+:2];
          parsed_step[j].credits |= desc_credits(s2_payload[s*SLOT_BITS+:8]);
          if (s2_next[s][FLIT_SLOTS]) begin
            remain_next |= s2_rest[s];
          end
        end
      end
    end

    // Beat fields
    starts = '0;
    for (int j = 0; j < FLIT_STARTS; j++) begin
      starts |= start[j];
    end
    chain_bad   = |(ends & s2_bad);

    parsed      = '0;
    parsed.data = BEAT_BITS'(s2_payload);
    cut_below   = 1'b0;
    for (int s = 0; s < FLIT_SLOTS; s++) begin
      cut_below      = cut_below | ends[s];
      parsed.keep[s] = !cut_below;
      parsed.sop[s]  = starts[s];
      if (starts[s]) begin
        parsed.cls[2*s+:2] = s2_payload[s*SLOT_BITS+DESC_CLASS_LSB+:2];
      end
    end
  end

  // ==========================================================================
  // Parse state and abort after link-down
  // ==========================================================================

  logic       s2_take;
  logic       parsed_valid;
  beat_info_t abort_beat;

  assign s2_take      = advance && s2_valid && !stopped && !link_down;
  assign parsed_valid = s2_take && !ends[0];

  always_comb begin
    abort_beat     = '0;
    abort_beat.cut = 1'b1;
  end

  logic abort_push;

  assign abort_push = abort_pending && !skid_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      remain        <= '0;
      stopped       <= 1'b0;
      abort_pending <= 1'b0;
    end else begin
      abort_pending <= (abort_pending && !abort_push) || (link_down && remain != '0);
      if (link_down) begin
        remain  <= '0;
        stopped <= 1'b0;
      end else if (s2_take) begin
        remain  <= chain_bad ? '0 : remain_next;
        stopped <= chain_bad;
      end
    end
  end

  assign desc_error = stopped;

  // ==========================================================================
  // Credit sums
  // ==========================================================================

  beat_info_t summed_beat;

  always_comb begin
    logic [FLIT_STARTS-1:0][SUM_BITS-1:0] part;
    summed_beat = parsed;
    for (int c = 0; c < CLASSES; c++) begin
      for (int j = 0; j < FLIT_STARTS; j++) begin
        part[j] = parsed_step[j].taken && parsed_step[j].cls == 2'(c) ?
            SUM_BITS'(parsed_step[j].credits) : '0;
      end
      summed_beat.credits[c] = (part[0] + part[1]) + (part[2] + part[3]);
    end
  end

  // ==========================================================================
  // Output register and skid
  // ==========================================================================

  logic       push_valid;
  beat_info_t push_beat;
  logic       out_valid;
  beat_info_t out_beat;
  beat_info_t skid_beat;
  logic       out_fire;

  assign push_valid = abort_push || parsed_valid;
  assign push_beat  = abort_pending ? abort_beat : summed_beat;
  assign out_fire   = out_valid && rx_tready;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else if (skid_valid) begin
      if (out_fire) begin
        skid_valid <= 1'b0;
      end
    end else if (push_valid) begin
      if (out_valid && !rx_tready) begin
        skid_valid <= 1'b1;
      end else begin
        out_valid <= 1'b1;
      end
    end else if (out_fire) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_valid) begin
      if (out_fire) begin
        out_beat <= skid_beat;
      end
    end else if (push_valid) begin
      if (out_valid && !rx_tready) begin
        skid_beat <= push_beat;
      end else begin
        out_beat <= push_beat;
      end
    end
  end

  assign rx_tvalid = out_valid;
  assign rx_tdata  = out_beat.data;
  assign rx_tkeep  = out_beat.keep;
  assign rx_tsop   = out_beat.sop;
  assign rx_tclass = out_beat.cls;
  assign rx_tabort = out_beat.cut;

  // ==========================================================================
  // Delivered credits
  // ==========================================================================
  // Reported in the handshake cycle itself, because the credit manager
  // checks a release of that cycle against the held count plus this
  // delivery. The output register holds the sums, so rx_tready only gates
  // them.

  for (genvar c = 0; c < CLASSES; c++) begin : g_delivered
    assign rx_delivered[c] = out_fire ? out_beat.credits[c] : '0;
  end

endmodule
