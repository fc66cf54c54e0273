// Testbench access to the core's store, router and slot map, through Verilator's public names
#pragma once
#include <cstdint>

#include "Vdsn_sc_decode_core___024root.h"

inline bool core_tag_mapped(Vdsn_sc_decode_core___024root* r, int tag) {
  return (r->dsn_sc_decode_core__DOT__u_scheduler__DOT__u_period__DOT__tag_mapped_q >> tag) & 1u;
}

inline int core_tag_slot(Vdsn_sc_decode_core___024root* r, int tag) {
  return (r->dsn_sc_decode_core__DOT__u_scheduler__DOT__u_period__DOT__tag_slot_q >> (3 * tag)) & 7u;
}

// Component c of the set in `slot`: lane c mod 16, entry c div 16
inline uint32_t core_store_state(Vdsn_sc_decode_core___024root* r, int slot, int component) {
  VlWide<160>* lanes[16] = {
      &r->dsn_sc_decode_core__DOT__u_store__DOT__g_lane__BRA__0__KET____DOT__u_lane__DOT__state_q,
      &r->dsn_sc_decode_core__DOT__u_store__DOT__g_lane__BRA__1__KET____DOT__u_lane__DOT__state_q,
      &r->dsn_sc_decode_core__DOT__u_store__DOT__g_lane__BRA__2__KET____DOT__u_lane__DOT__state_q,
      &r->dsn_sc_decode_core__DOT__u_store__DOT__g_lane__BRA__3__KET____DOT__u_lane__DOT__state_q,
      &r->dsn_sc_decode_core__DOT__u_store__DOT__g_lane__BRA__4__KET____DOT__u_lane__DOT__state_q,
      &r->dsn_sc_decode_core__DOT__u_store__DOT__g_lane__BRA__5__KET____DOT__u_lane__DOT__state_q,
      &r->dsn_sc_decode_core__DOT__u_store__DOT__g_lane__BRA__6__KET____DOT__u_lane__DOT__state_q,
      &r->dsn_sc_decode_core__DOT__u_store__DOT__g_lane__BRA__7__KET____DOT__u_lane__DOT__state_q,
      &r->dsn_sc_decode_core__DOT__u_store__DOT__g_lane__BRA__8__KET____DOT__u_lane__DOT__state_q,
      &r->dsn_sc_decode_core__DOT__u_store__DOT__g_lane__BRA__9__KET____DOT__u_lane__DOT__state_q,
      &r->dsn_sc_decode_core__DOT__u_store__DOT__g_lane__BRA__10__KET____DOT__u_lane__DOT__state_q,
      &r->dsn_sc_decode_core__DOT__u_store__DOT__g_lane__BRA__11__KET____DOT__u_lane__DOT__state_q,
      &r->dsn_sc_decode_core__DOT__u_store__DOT__g_lane__BRA__12__KET____DOT__u_lane__DOT__state_q,
      &r->dsn_sc_decode_core__DOT__u_store__DOT__g_lane__BRA__13__KET____DOT__u_lane__DOT__state_q,
      &r->dsn_sc_decode_core__DOT__u_store__DOT__g_lane__BRA__14__KET____DOT__u_lane__DOT__state_q,
      &r->dsn_sc_decode_core__DOT__u_store__DOT__g_lane__BRA__15__KET____DOT__u_lane__DOT__state_q,
  };
  const int lane = component & 15;
  const int entry = component >> 4;
  return (*lanes[lane])[slot * 32 + entry];
}

inline int core_near_peak(Vdsn_sc_decode_core___024root* r) {
  return r->dsn_sc_decode_core__DOT__u_store__DOT__near_peak_q;
}

inline int core_arriving_peak(Vdsn_sc_decode_core___024root* r) {
  return r->dsn_sc_decode_core__DOT__u_store__DOT__arriving_peak_q;
}

// Groups in the crossing-update router: its buffer and its pick register
inline int core_route_level(Vdsn_sc_decode_core___024root* r) {
  return r->dsn_sc_decode_core__DOT__u_scheduler__DOT__u_route__DOT__level_q;
}

inline int core_route_picking(Vdsn_sc_decode_core___024root* r) {
  return r->dsn_sc_decode_core__DOT__u_scheduler__DOT__u_route__DOT__pick_valid_q;
}

// Holds the lanes of `mask` not ready as the router sees them
inline void core_hold_lanes(Vdsn_sc_decode_core___024root* r, uint16_t mask) {
  r->dsn_sc_decode_core__DOT__u_scheduler__DOT__lane_ready__VforceEn = mask;
  r->dsn_sc_decode_core__DOT__u_scheduler__DOT__lane_ready__VforceVal = 0;
}
