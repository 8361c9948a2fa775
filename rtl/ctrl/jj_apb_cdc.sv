// ============================================================================
// jj_apb_cdc.sv : APB slave with request and acknowledge crossing
// ============================================================================

module jj_apb_cdc
  import jj_regs_pkg::*;
#(
    parameter int unsigned STAGES = 2
) (
    // APB domain, with the core reset as seen in that domain
    input  logic                     apb_clk,
    input  logic                     apb_rst,
    input  logic                     core_rst_apb,
    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic [REG_ADDR_BITS-1:0] paddr,
    input  logic [             31:0] pwdata,
    output logic [             31:0] prdata,
    output logic                     pready,
    output logic                     pslverr,

    // Core domain
    input  logic                     clk,
    input  logic                     rst,
    output logic                     acc_valid,
    output logic                     acc_write,
    output logic [REG_ADDR_BITS-1:0] acc_addr,
    output logic [             31:0] acc_wdata,
    input  logic [             31:0] acc_rdata
);

  // ==========================================================================
  // APB side
  // ==========================================================================
  // A four-phase handshake carries one access at a time. Address, data and
  // direction are held from the rise of req and the read data from the rise
  // of ack, each until the next access, so only req, ack and the core ready
  // flag pass through synchronizers.

  typedef enum logic [1:0] {
    APB_IDLE = 2'd0,
    APB_WAIT = 2'd1,
    APB_DONE = 2'd2
  } apb_state_e;

  apb_state_e                     apb_state;
  logic                           req;
  logic       [REG_ADDR_BITS-1:0] addr_q;
  logic       [             31:0] wdata_q;
  logic                           write_q;
  logic                           ack;
  logic                           core_ready;
  logic                           ack_apb;
  logic                           core_ready_apb;
  logic       [             31:0] rdata_q;
  logic                           access;
  logic                           start;

  jj_sync #(
      .WIDTH (2),
      .STAGES(STAGES)
  ) u_sync_apb (
      .clk     (apb_clk),
      .rst     (apb_rst),
      .data_in ({core_ready, ack}),
      .data_out({core_ready_apb, ack_apb})
  );

  assign access = psel && penable;

  // The APB view of the core reset lags the core by its synchronizer. An
  // access that starts while it is high waits a few cycles before it fails,
  // so that an access just after the core reset ends still completes.
  localparam int unsigned GRACE = STAGES + 2;
  localparam int unsigned GRACE_BITS = $clog2(GRACE + 1);

  logic [GRACE_BITS-1:0] grace;
  logic                  reset_fail;

  assign reset_fail = access && core_rst_apb && grace == GRACE_BITS'(GRACE);

  always_ff @(posedge apb_clk) begin
    if (apb_rst || !access || !core_rst_apb || apb_state != APB_IDLE) begin
      grace <= '0;
    end else if (grace != GRACE_BITS'(GRACE)) begin
      grace <= grace + 1'b1;
    end
  end

  assign start = access && !core_rst_apb && core_ready_apb && !ack_apb;

  // The access fields are data qualified by req and have no reset. An APB
  // reset drops req while the core can still take a request that it has
  // already seen, and the core then reads these flops for a few cycles.
  always_ff @(posedge apb_clk) begin
    if (!apb_rst && apb_state == APB_IDLE && start) begin
      addr_q  <= paddr;
      wdata_q <= pwdata;
      write_q <= pwrite;
    end
  end

  always_ff @(posedge apb_clk) begin
    if (apb_rst) begin
      apb_state <= APB_IDLE;
      req       <= 1'b0;
      prdata    <= '0;
      pslverr   <= 1'b0;
    end else begin
      case (apb_state)
        APB_IDLE: begin
          if (reset_fail) begin
            apb_state <= APB_DONE;
            prdata    <= '0;
            pslverr   <= 1'b1;
          end else if (start) begin
            apb_state <= APB_WAIT;
            req       <= 1'b1;
          end
        end
        APB_WAIT: begin
          if (core_rst_apb) begin
            apb_state <= APB_DONE;
            req       <= 1'b0;
            prdata    <= '0;
            pslverr   <= 1'b1;
          end else if (ack_apb) begin
            apb_state <= APB_DONE;
            req       <= 1'b0;
            prdata    <= write_q ? '0 : rdata_q;
            pslverr   <= 1'b0;
          end
        end
        default: begin
          apb_state <= APB_IDLE;
        end
      endcase
    end
  end

  assign pready = apb_state == APB_DONE && !apb_rst;

  // ==========================================================================
  // Core side
  // ==========================================================================
  // After a core reset the side waits until the synchronizer has flushed and
  // req is low, so a request raised before the reset is never executed. The
  // APB side ends such a request with PSLVERR and starts a new one only once
  // core_ready is back.

  typedef enum logic [1:0] {
    CORE_WAIT = 2'd0,
    CORE_IDLE = 2'd1,
    CORE_ACK  = 2'd2
  } core_state_e;

  core_state_e core_state;
  logic        req_core;
  logic        flushed;

  jj_sync #(
      .WIDTH (2),
      .STAGES(STAGES)
  ) u_sync_core (
      .clk     (clk),
      .rst     (rst),
      .data_in ({1'b1, req}),
      .data_out({flushed, req_core})
  );

  assign acc_valid = core_state == CORE_IDLE && req_core;
  assign acc_write = write_q;
  assign acc_addr  = addr_q;
  assign acc_wdata = wdata_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      core_state <= CORE_WAIT;
      core_ready <= 1'b0;
      ack        <= 1'b0;
    end else begin
      case (core_state)
        CORE_WAIT: begin
          if (flushed && !req_core) begin
            core_state <= CORE_IDLE;
            core_ready <= 1'b1;
          end
        end
        CORE_IDLE: begin
          if (req_core) begin
            core_state <= CORE_ACK;
            ack        <= 1'b1;
          end
        end
        default: begin
          if (!req_core) begin
            core_state <= CORE_IDLE;
            ack        <= 1'b0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      rdata_q <= '0;
    end else if (acc_valid) begin
      rdata_q <= acc_rdata;
    end
  end

endmodule
