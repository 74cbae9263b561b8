// IEEE 1149.1 test access port with IDCODE, BYPASS and a register-access
// data register. A REGACC scan captures the status and read data of the last
// access, and its Update-DR hands the shifted write flag, address and data to
// the TCK crossing. The update is taken only if the capture of the same scan
// showed busy clear, so a scan that saw busy can simply be repeated.
module cnm_tap
  import cnm_pkg::*;
(
  input  logic i_tck,
  // TRST* resets the controller asynchronously and the rest synchronously
  // verilator lint_off SYNCASYNCNET
  input  logic i_trst_n,
  // verilator lint_on SYNCASYNCNET
  input  logic i_tms,
  input  logic i_tdi,
  output logic o_tdo,
  output logic o_tdo_oe,

  output logic                    o_logic_reset,
  output logic                    o_acc_valid,
  output logic                    o_acc_write,
  output logic [  REG_ADDR_W-1:0] o_acc_addr,
  output logic [            31:0] o_acc_wdata,
  input  logic [TAP_STATUS_W-1:0] i_acc_status,
  input  logic [            31:0] i_acc_rdata
);

  typedef enum logic [3:0] {
    ST_RESET      = 4'hF,
    ST_IDLE       = 4'hC,
    ST_SELECT_DR  = 4'h7,
    ST_CAPTURE_DR = 4'h6,
    ST_SHIFT_DR   = 4'h2,
    ST_EXIT1_DR   = 4'h1,
    ST_PAUSE_DR   = 4'h3,
    ST_EXIT2_DR   = 4'h0,
    ST_UPDATE_DR  = 4'h5,
    ST_SELECT_IR  = 4'h4,
    ST_CAPTURE_IR = 4'hE,
    ST_SHIFT_IR   = 4'hA,
    ST_EXIT1_IR   = 4'h9,
    ST_PAUSE_IR   = 4'hB,
    ST_EXIT2_IR   = 4'h8,
    ST_UPDATE_IR  = 4'hD
  } tap_state_e;

  localparam logic [IR_W-1:0] IR_CAPTURE = 4'b0001;
  localparam int unsigned IDCODE_W = 32;

  // REGACC field positions
  localparam int unsigned DR_DATA_LSB = 0;
  localparam int unsigned DR_ADDR_LSB = 32;
  localparam int unsigned DR_WRITE_BIT = DR_ADDR_LSB + REG_ADDR_W;
  localparam int unsigned DR_STATUS_LSB = DR_WRITE_BIT + 1;

  tap_state_e state_r;
  tap_state_e state_nxt;
  logic [IR_W-1:0] ir_r;
  logic [IR_W-1:0] ir_shift_r;
  logic [REGACC_DR_W-1:0] dr_shift_r;
  logic accept_r;
  logic dropped_r;
  logic busy_seen;
  logic [TAP_STATUS_W-1:0] status_seen;
  logic tdo_r;
  logic tdo_oe_r;
  logic shifting;

  // Controller
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_RESET:      state_nxt = i_tms ? ST_RESET : ST_IDLE;
      ST_IDLE:       state_nxt = i_tms ? ST_SELECT_DR : ST_IDLE;
      ST_SELECT_DR:  state_nxt = i_tms ? ST_SELECT_IR : ST_CAPTURE_DR;
      ST_CAPTURE_DR: state_nxt = i_tms ? ST_EXIT1_DR : ST_SHIFT_DR;
      ST_SHIFT_DR:   state_nxt = i_tms ? ST_EXIT1_DR : ST_SHIFT_DR;
      ST_EXIT1_DR:   state_nxt = i_tms ? ST_UPDATE_DR : ST_PAUSE_DR;
      ST_PAUSE_DR:   state_nxt = i_tms ? ST_EXIT2_DR : ST_PAUSE_DR;
      ST_EXIT2_DR:   state_nxt = i_tms ? ST_UPDATE_DR : ST_SHIFT_DR;
      ST_UPDATE_DR:  state_nxt = i_tms ? ST_SELECT_DR : ST_IDLE;
      ST_SELECT_IR:  state_nxt = i_tms ? ST_RESET : ST_CAPTURE_IR;
      ST_CAPTURE_IR: state_nxt = i_tms ? ST_EXIT1_IR : ST_SHIFT_IR;
      ST_SHIFT_IR:   state_nxt = i_tms ? ST_EXIT1_IR : ST_SHIFT_IR;
      ST_EXIT1_IR:   state_nxt = i_tms ? ST_UPDATE_IR : ST_PAUSE_IR;
      ST_PAUSE_IR:   state_nxt = i_tms ? ST_EXIT2_IR : ST_PAUSE_IR;
      ST_EXIT2_IR:   state_nxt = i_tms ? ST_UPDATE_IR : ST_SHIFT_IR;
      ST_UPDATE_IR:  state_nxt = i_tms ? ST_SELECT_DR : ST_IDLE;
      // An unknown state after power-up without TRST* recovers like any
      // other state, by TMS held high
      default:       state_nxt = ST_RESET;
    endcase
  end

  // TRST* must act without TCK, so the controller and IR reset asynchronously
  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      state_r <= ST_RESET;
      ir_r    <= IR_IDCODE;
    end else begin
      state_r <= state_nxt;
      if (state_r == ST_RESET) begin
        ir_r <= IR_IDCODE;
      end else if (state_r == ST_UPDATE_IR) begin
        ir_r <= ir_shift_r;
      end
    end
  end

  // Instruction shift register
  always_ff @(posedge i_tck) begin
    if (state_r == ST_CAPTURE_IR) begin
      ir_shift_r <= IR_CAPTURE;
    end else if (state_r == ST_SHIFT_IR) begin
      ir_shift_r <= {i_tdi, ir_shift_r[IR_W-1:1]};
    end
  end

  // Status seen by the capture
  // An update ignored while an access was in flight shows busy at the next
  // capture too, even if that access has ended by then.
  assign busy_seen = i_acc_status[TAP_ST_BUSY] || dropped_r;

  always_comb begin
    status_seen              = '0;
    status_seen[TAP_ST_BUSY] = busy_seen;
    status_seen[TAP_ST_DONE] = i_acc_status[TAP_ST_DONE] && !busy_seen;
    status_seen[TAP_ST_ERR]  = i_acc_status[TAP_ST_ERR] && !busy_seen;
  end

  // Data registers
  always_ff @(posedge i_tck) begin
    if (state_r == ST_CAPTURE_DR) begin
      unique case (ir_r)
        IR_IDCODE: dr_shift_r[IDCODE_W-1:0] <= TAP_IDCODE;
        IR_REGACC: begin
          dr_shift_r                              <= '0;
          dr_shift_r[DR_STATUS_LSB+:TAP_STATUS_W] <= status_seen;
          dr_shift_r[DR_DATA_LSB+:32]             <= i_acc_rdata;
        end
        default:   dr_shift_r[0] <= 1'b0;
      endcase
    end else if (state_r == ST_SHIFT_DR) begin
      unique case (ir_r)
        IR_IDCODE: dr_shift_r[IDCODE_W-1:0] <= {i_tdi, dr_shift_r[IDCODE_W-1:1]};
        IR_REGACC: dr_shift_r <= {i_tdi, dr_shift_r[REGACC_DR_W-1:1]};
        default:   dr_shift_r[0] <= i_tdi;
      endcase
    end
  end

  // Update decision, taken at capture
  always_ff @(posedge i_tck) begin
    if (!i_trst_n || state_r == ST_RESET) begin
      accept_r  <= 1'b0;
      dropped_r <= 1'b0;
    end else if (state_r == ST_CAPTURE_DR) begin
      accept_r  <= (ir_r == IR_REGACC) && !busy_seen;
      dropped_r <= 1'b0;
    end else if (state_r == ST_UPDATE_DR && ir_r == IR_REGACC && !accept_r) begin
      dropped_r <= i_acc_status[TAP_ST_BUSY];
    end
  end

  assign o_logic_reset = (state_r == ST_RESET);
  assign o_acc_valid = (state_r == ST_UPDATE_DR) && (ir_r == IR_REGACC) && accept_r;
  assign o_acc_write = dr_shift_r[DR_WRITE_BIT];
  assign o_acc_addr  = dr_shift_r[DR_ADDR_LSB+:REG_ADDR_W];
  assign o_acc_wdata = dr_shift_r[DR_DATA_LSB+:32];

  // TDO on the falling edge
  assign shifting    = (state_r == ST_SHIFT_IR) || (state_r == ST_SHIFT_DR);

  always_ff @(negedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      tdo_oe_r <= 1'b0;
    end else begin
      tdo_oe_r <= shifting;
    end
  end

  always_ff @(negedge i_tck) begin
    tdo_r <= (state_r == ST_SHIFT_IR) ? ir_shift_r[0] : dr_shift_r[0];
  end

  assign o_tdo    = tdo_r;
  assign o_tdo_oe = tdo_oe_r;

  // Assertions
  property p_valid_in_update;
    @(posedge i_tck) disable iff (!i_trst_n) o_acc_valid |-> (state_r == ST_UPDATE_DR) && (ir_r == IR_REGACC);
  endproperty
  a_valid_in_update :
  assert property (p_valid_in_update);

  property p_valid_one_cycle;
    @(posedge i_tck) disable iff (!i_trst_n) o_acc_valid |=> !o_acc_valid;
  endproperty
  a_valid_one_cycle :
  assert property (p_valid_one_cycle);

  property p_oe_in_shift;
    @(posedge i_tck) disable iff (!i_trst_n) o_tdo_oe |-> shifting;
  endproperty
  a_oe_in_shift :
  assert property (p_oe_in_shift);

endmodule
