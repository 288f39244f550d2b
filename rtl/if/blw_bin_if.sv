// Binaural link to the timebase, the AGC and the control unit. Events go on the
// link's own event port.

interface blw_bin_if;
  import blw_pkg::*;
  import blw_bin_pkg::*;

  // Slot grid and the follower's slot-length requests. The timebase samples adjust
  // and adjust_cycles in the cycle of each slot tick and applies them to the slot
  // that this tick starts. It refuses a step while stimulating is high and ends a
  // step's hold as soon as it rises.
  logic                             slot_tick;
  logic        [    SlotPhaseW-1:0] slot_phase;
  logic        [    TimestampW-1:0] slot_count;
  logic                             stimulating;

  bin_adjust_e                      adjust;
  logic        [      BinStepW-1:0] adjust_cycles;

  // AGC pairing. The link changes sample_index, link_active, linked_atten and
  // remote_atten only in the slot tick cycle, and they hold for the whole slot.
  // sample_index holds bits 3:0 of the shared count of the slot that the tick starts,
  // the sample j that linked_atten applies to, and both attenuations are those paired
  // for sample j - K. agc_link is the bit of the map that the AGC uses, which the link
  // sends in the state of its frames, and AGC_LINKED is link_active.
  logic                             own_valid;
  logic        [     AgcAttenW-1:0] own_atten;
  logic                             agc_link;

  logic        [     BinIndexW-1:0] sample_index;
  logic                             link_active;
  logic        [     AgcAttenW-1:0] linked_atten;
  logic        [     AgcAttenW-1:0] remote_atten;

  // Configuration
  logic                             enable;
  bin_role_e                        role;
  logic        [ BinDownSlotsW-1:0] down_slots;
  logic        [BinModemDelayW-1:0] modem_delay;
  logic signed [    BinOffsetW-1:0] offset;

  // Status
  bin_state_e                       state;
  bin_role_e                        far_role;
  logic                             role_mismatch;
  logic                             agc_linked;
  logic signed [  BinPhaseErrW-1:0] phase_error;
  logic                             state_change;

  // Shared count
  logic                             count_valid;
  logic        [     BinCountW-1:0] shared_count;
  logic                             count_jump;

  // Mailbox send
  logic                             mail_tx_valid;
  logic                             mail_tx_ready;
  logic        [  BinMailWordW-1:0] mail_tx_word;
  logic                             mail_tx_busy;
  logic        [   BinMailNumW-1:0] mail_tx_num;
  logic                             mail_tx_done;

  // Mailbox receive
  logic                             mail_rx_valid;
  logic        [  BinMailWordW-1:0] mail_rx_word;
  logic        [   BinMailNumW-1:0] mail_rx_num;
  logic                             mail_rx_new;
  logic                             mail_rx_read;
  logic        [  BinMailLostW-1:0] mail_lost;

  modport timebase(
      output slot_tick,
      output slot_phase,
      output slot_count,
      output stimulating,
      input adjust,
      input adjust_cycles
  );

  modport agc(
      output own_valid,
      output own_atten,
      output agc_link,
      input sample_index,
      input link_active,
      input linked_atten,
      input remote_atten
  );

  modport ctrl(
      output enable,
      output role,
      output down_slots,
      output modem_delay,
      output offset,
      input state,
      input far_role,
      input role_mismatch,
      input agc_linked,
      input phase_error,
      input state_change,
      input count_valid,
      input shared_count,
      input count_jump,
      output mail_tx_valid,
      input mail_tx_ready,
      output mail_tx_word,
      input mail_tx_busy,
      input mail_tx_num,
      input mail_tx_done,
      input mail_rx_valid,
      input mail_rx_word,
      input mail_rx_num,
      input mail_rx_new,
      output mail_rx_read,
      input mail_lost
  );

  modport link(
      input slot_tick,
      input slot_phase,
      input slot_count,
      input stimulating,
      output adjust,
      output adjust_cycles,
      input own_valid,
      input own_atten,
      input agc_link,
      output sample_index,
      output link_active,
      output linked_atten,
      output remote_atten,
      input enable,
      input role,
      input down_slots,
      input modem_delay,
      input offset,
      output state,
      output far_role,
      output role_mismatch,
      output agc_linked,
      output phase_error,
      output state_change,
      output count_valid,
      output shared_count,
      output count_jump,
      input mail_tx_valid,
      output mail_tx_ready,
      input mail_tx_word,
      output mail_tx_busy,
      output mail_tx_num,
      output mail_tx_done,
      output mail_rx_valid,
      output mail_rx_word,
      output mail_rx_num,
      output mail_rx_new,
      input mail_rx_read,
      output mail_lost
  );
endinterface
