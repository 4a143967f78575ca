-- ============================================================================
-- mpsn_table.m
-- Cycle model of one tag of the engine's tag table
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and switches
-- ----------------------------------------------------------------------------

const
  RETRY_LIMIT  : 1;      -- R, deadlines 1..R retransmit and R+1 ends the phase
  FLIGHT       : 3;      -- transmissions whose answer may still arrive
  PHASES       : 3;      -- phases started on the tag per run
  FIX_SEND_END : true;   -- a send taken in the cycle the phase ends counts for quarantine

-- ----------------------------------------------------------------------------
-- Types and state
-- ----------------------------------------------------------------------------

type
  phase_t  : 0..PHASES;
  tstate_t : enum { T_FREE, T_WAIT, T_QUAR };
  slot_t   : 0..FLIGHT-1;

  flight_t : record
    valid : boolean;
    phase : phase_t;      -- ghost phase of the transmission
  end;

var
  -- engine registers, the only writer of the tag entry
  state     : tstate_t;
  phase     : phase_t;
  started   : phase_t;
  pending   : boolean;        -- retransmission wanted
  sent      : 0..RETRY_LIMIT+1;
  ended     : array [phase_t] of boolean;

  -- engine to recovery manager, registered
  alloc_q   : boolean;
  end_q     : boolean;
  endquar_q : boolean;

  -- recovery manager registers
  rm_wait   : boolean;
  rm_count  : 0..RETRY_LIMIT+1;
  rm_quar   : boolean;

  -- receiver to engine, registered event
  evt_q     : boolean;
  evt_phase : phase_t;

  -- ring
  flight    : array [slot_t] of flight_t;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function in_flight() : boolean;
begin
  return exists i : slot_t do flight[i].valid endexists;
end;

function free_slot() : boolean;
begin
  return exists i : slot_t do !flight[i].valid endexists;
end;

procedure launch(p : phase_t);
var done : boolean;
begin
  done := false;
  for i : slot_t do
    if !done & !flight[i].valid then
      flight[i].valid := true;
      flight[i].phase := p;
      done := true;
    endif;
  endfor;
  assert done "no room on the ring model";
end;

procedure end_phase(quarantine : boolean);
begin
  if ended[phase] then error "phase ended twice"; endif;
  ended[phase] := true;
  if quarantine then state := T_QUAR; else state := T_FREE; endif;
  pending := false;
  sent := 0;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle
-- ----------------------------------------------------------------------------

-- rx      : response of flight slot rx_slot reaches the receiver
-- lose    : response of flight slot rx_slot is lost on the ring
-- dl      : recovery manager raises a deadline
-- rel     : recovery manager raises a release
-- take    : transmitter takes the engine's offer at a slot start
-- alloc   : a request wants the tag
ruleset rx : boolean; lose : boolean; rx_slot : slot_t; dl : boolean; rel : boolean;
        take : boolean; alloc : boolean do
  rule "clock"
    !(rx & lose)
    & ((rx | lose) -> flight[rx_slot].valid)
    & !(dl & rel)
    & (dl -> (rm_wait & rm_count <= RETRY_LIMIT))
    & (rel -> (rm_quar & !in_flight() & !evt_q))
    & (take -> (state = T_WAIT & pending & free_slot()))
    & (alloc -> (state = T_FREE & started < PHASES))
  ==>
  var
    last       : boolean;
    accept     : boolean;
    nx_evt     : boolean;
    nx_evt_ph  : phase_t;
    nx_alloc   : boolean;
    nx_end     : boolean;
    nx_endquar : boolean;
    tx_phase   : phase_t;
    sends      : 0..RETRY_LIMIT+2;
  begin
    last := dl & rm_count = RETRY_LIMIT;
    nx_evt := false;
    undefine nx_evt_ph;
    nx_alloc := false;
    nx_end := false;
    nx_endquar := false;
    tx_phase := phase;

    -- receiver compares with the registered tag view
    if rx then
      if state = T_WAIT then
        nx_evt := true;
        nx_evt_ph := flight[rx_slot].phase;
      endif;
      undefine flight[rx_slot];
      flight[rx_slot].valid := false;
    endif;
    if lose then
      undefine flight[rx_slot];
      flight[rx_slot].valid := false;
    endif;

    -- transmitter takes the packet offered from the registered entry
    if take then
      launch(tx_phase);
    endif;

    -- engine applies the events against its own state
    accept := evt_q & state = T_WAIT;
    if evt_q & state = T_WAIT & evt_phase != phase then
      error "late response matched a later phase";
    endif;
    if rel & state != T_QUAR then error "release of a tag that is not quarantined"; endif;

    sends := sent;
    if take & (FIX_SEND_END | !(accept | last)) then sends := sends + 1; endif;

    if state = T_WAIT then
      if accept then
        -- a response in the cycle of the last deadline wins
        nx_end := true;
        nx_endquar := sends > 1;
        end_phase(nx_endquar);
      elsif dl & last then
        nx_end := true;
        nx_endquar := sends > 0;
        end_phase(nx_endquar);
      else
        if take then
          pending := false;
          if sent <= RETRY_LIMIT then sent := sent + 1; endif;
        endif;
        if dl then pending := true; endif;
      endif;
    elsif state = T_QUAR then
      if rel then state := T_FREE; endif;
    else
      if alloc then
        state := T_WAIT;
        started := started + 1;
        phase := started;
        pending := true;
        sent := 0;
        nx_alloc := true;
      endif;
    endif;

    -- recovery manager registers
    if dl then rm_count := rm_count + 1; endif;
    if rel then rm_quar := false; endif;
    if end_q then
      rm_wait := false;
      rm_count := 0;
      if endquar_q then rm_quar := true; endif;
    endif;
    if alloc_q then
      rm_wait := true;
      rm_count := 0;
    endif;

    -- pipeline registers
    alloc_q := nx_alloc;
    end_q := nx_end;
    endquar_q := nx_endquar;
    evt_q := nx_evt;
    if nx_evt then evt_phase := nx_evt_ph; else undefine evt_phase; endif;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Start and properties
-- ----------------------------------------------------------------------------

startstate
begin
  state := T_FREE;
  phase := 0;
  started := 0;
  pending := false;
  sent := 0;
  for p : phase_t do ended[p] := false; endfor;
  alloc_q := false;
  end_q := false;
  endquar_q := false;
  rm_wait := false;
  rm_count := 0;
  rm_quar := false;
  evt_q := false;
  undefine evt_phase;
  for i : slot_t do
    undefine flight[i];
    flight[i].valid := false;
  endfor;
end;

invariant "recovery and engine agree on quarantine"
  rm_quar -> state = T_QUAR;

invariant "a waiting tag has a phase that has not ended"
  state = T_WAIT -> !ended[phase];

liveness "every started phase ends"
  state != T_WAIT;
