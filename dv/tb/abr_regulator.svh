// REGULATOR KNOBS
int unsigned     reg_settle = 40;  // rising request to rising acknowledge
int unsigned     reg_leave = 2;  // rising request to the supply leaving nominal
int unsigned     reg_return = 30;  // falling request to falling acknowledge
bit              reg_no_ack = 1'b0;
int              reg_drop_after = -1;
int              reg_hold_after_fall = 0;
int unsigned     reg_withdraw_answer = 8;

// REGULATOR OBSERVERS
int unsigned     reg_rises = 0;
bit              reg_level_changed_high = 1'b0;
longint unsigned reg_rise_cycle = 0;
longint unsigned reg_ack_cycle = 0;
longint unsigned reg_fall_cycle = 0;
longint unsigned reg_nominal_cycle = 0;
int unsigned     reg_protocol_errors = 0;

// Levels sampled at each rising request, and the cycle stamps of every
// request, at the edge where the port changed
int              reg_levels                                                     [$];
longint unsigned reg_rise_cycles                                                [$];
longint unsigned reg_ack_cycles                                                 [$];
longint unsigned reg_fall_cycles                                                [$];
longint unsigned reg_nominal_cycles                                             [$];

// Response bound, synchronizer depth and margin of the supply-nominal status
localparam int unsigned RegNominalWait = 19;
localparam int unsigned RegResponseBound = 16;
localparam int unsigned RegSyncDepth = 2;
localparam int RegLevelNominal = 64;

import "DPI-C" abr_dpi_supply_level = function void tb_dpi_supply_level(input int level);

typedef enum int {
  RegulatorNominal,
  RegulatorSettling,
  RegulatorSettled,
  RegulatorDropped,
  RegulatorWithdrawn,
  RegulatorHolding,
  RegulatorReturning
} regulator_state_e;

regulator_state_e       reg_state = RegulatorNominal;
bit                     reg_left = 1'b0;  // the supply has left nominal for this request
bit                     reg_req_q = 1'b0;
logic             [5:0] reg_level_q = '0;  // sampled at the rising request
logic             [5:0] reg_level_seen_q = '0;
bit                     reg_release_req = 1'b0;
bit                     reg_rst_q = 1'b0;
longint unsigned        reg_core_release_cycle = 0;
longint unsigned        reg_hold_cycle = 0;

function automatic void reg_defaults();
  reg_settle          = 40;
  reg_leave           = 2;
  reg_return          = 30;
  reg_no_ack          = 1'b0;
  reg_drop_after      = -1;
  reg_hold_after_fall = 0;
  reg_withdraw_answer = 8;
endfunction

function automatic void reg_protocol_error(input string msg);
  reg_protocol_errors++;
  tb_error($sformatf("regulator port: %s", msg));
endfunction

function automatic void reg_to_nominal();
  supply_ack <= 1'b0;
  reg_state         = RegulatorNominal;
  reg_nominal_cycle = cycle;
  reg_nominal_cycles.push_back(cycle);
  if (reg_left) tb_dpi_supply_level(RegLevelNominal);
  reg_left = 1'b0;
endfunction

always @(posedge clk) begin
  bit req_now;
  req_now = supply_req === 1'b1;

  // DESIGN SIDE
  // Flops behind the reset synchronizer can start from a random value and
  // take the reset only at the first edge, so that edge is not checked.
  if (rst_n !== 1'b1 && req_now && cycle != 0)
    reg_protocol_error("supply_req_o high in core reset");
  if (rst_n === 1'b1 && !reg_rst_q) reg_core_release_cycle = cycle;
  reg_rst_q = rst_n === 1'b1;
  if (req_now && reg_req_q && supply_level !== reg_level_seen_q) begin
    reg_level_changed_high = 1'b1;
    reg_protocol_error($sformatf(
                       "supply_level_o changed from %0d to %0d while the request was high",
                       reg_level_seen_q,
                       supply_level
                       ));
  end

  // FALLING REQUEST
  // The design changed the request at the previous edge, and every stamp
  // counts from that edge.
  if (!req_now && reg_req_q) begin
    reg_fall_cycle = cycle - 1;
    reg_fall_cycles.push_back(reg_fall_cycle);
    case (reg_state)
      RegulatorSettling: begin
        if (reg_left) reg_state = RegulatorWithdrawn;
        else reg_to_nominal();
      end
      RegulatorSettled: begin
        reg_state      = reg_hold_after_fall != 0 ? RegulatorHolding : RegulatorReturning;
        reg_hold_cycle = reg_fall_cycle;
      end
      RegulatorDropped: reg_to_nominal();
      default: ;
    endcase
  end

  // RISING REQUEST
  if (req_now && !reg_req_q) begin
    reg_rises++;
    reg_levels.push_back(int'(supply_level));
    reg_level_q = supply_level;
    if (reg_state != RegulatorNominal)
      reg_protocol_error(
          $sformatf("request rose while the regulator was not nominal (%s)", reg_state.name()));
    else if (reg_rises > 1 && cycle - 1 - reg_fall_cycle < RegNominalWait)
      reg_protocol_error($sformatf(
                         "request rose %0d cycles after it fell", cycle - 1 - reg_fall_cycle));
    else if (reg_rises > 1 && cycle - 1 - reg_nominal_cycle <= RegSyncDepth)
      reg_protocol_error(
          $sformatf(
          "request rose %0d cycles after the acknowledge fell", cycle - 1 - reg_nominal_cycle));
    if (cycle - 1 - reg_core_release_cycle < RegNominalWait)
      reg_protocol_error(
          $sformatf(
          "request rose %0d cycles after the core reset release", cycle - 1 - reg_core_release_cycle
          ));
    reg_rise_cycle = cycle - 1;
    reg_rise_cycles.push_back(reg_rise_cycle);
    reg_state = RegulatorSettling;
  end
  reg_req_q        = req_now;
  reg_level_seen_q = supply_level;

  // SUPPLY AND ACKNOWLEDGE
  case (reg_state)
    RegulatorSettling: begin
      if (!reg_left && cycle - reg_rise_cycle >= longint'(reg_leave < reg_settle ? reg_leave :
                                                         reg_settle)) begin
        reg_left = 1'b1;
        tb_dpi_supply_level(int'(reg_level_q));
      end
      if (!reg_no_ack && cycle - reg_rise_cycle >= longint'(reg_settle)) begin
        supply_ack <= 1'b1;
        reg_ack_cycle = cycle;
        reg_ack_cycles.push_back(cycle);
        reg_state = RegulatorSettled;
      end
    end
    RegulatorSettled: begin
      if (reg_drop_after >= 0 && cycle > reg_ack_cycle &&
          cycle - reg_ack_cycle >= longint'(reg_drop_after)) begin
        reg_drop_after = -1;
        reg_to_nominal();
        reg_state = RegulatorDropped;
      end
    end
    RegulatorWithdrawn: begin
      if (cycle - reg_fall_cycle >= longint'(reg_withdraw_answer)) begin
        supply_ack <= 1'b1;
        reg_ack_cycle = cycle;
        reg_ack_cycles.push_back(cycle);
        reg_hold_cycle = cycle;
        reg_state      = RegulatorReturning;
      end
    end
    RegulatorHolding: begin
      if (reg_hold_after_fall < 0 ? reg_release_req :
          cycle - reg_hold_cycle >= longint'(reg_hold_after_fall)) begin
        reg_hold_cycle = cycle;
        reg_state      = RegulatorReturning;
      end
    end
    RegulatorReturning: begin
      if (cycle - reg_hold_cycle >= longint'(reg_return)) reg_to_nominal();
    end
    default: ;
  endcase
  reg_release_req = 1'b0;
end

// Ends an acknowledge held by reg_hold_after_fall = -1
task automatic reg_release();
  while (reg_state == RegulatorSettled) @(posedge clk);
  if (reg_state != RegulatorHolding) return;
  reg_release_req = 1'b1;
  while (reg_state == RegulatorHolding) begin
    @(posedge clk);
    reg_release_req = 1'b1;
  end
endtask

task automatic reg_wait_nominal(input longint unsigned limit = 4_000_000);
  longint unsigned start;
  start = cycle;
  while (reg_state != RegulatorNominal || supply_ack !== 1'b0) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      tb_error($sformatf("regulator not back at nominal within %0d cycles", limit));
      break;
    end
  end
endtask
