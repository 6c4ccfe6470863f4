rtl/hold/hfh_hold_handles.v
rtl/hold/hfh_hold_admit.v
rtl/hold/hfh_hold_requests.v
rtl/hold/hfh_hold_slot_offer.v
rtl/hold/hfh_hold_slots.v
rtl/hold/hfh_hold_shadow.v
rtl/hold/hfh_hold_update.v
rtl/hold/hfh_hold_parked.v
rtl/hold/hfh_hold_segs.v
rtl/hold/hfh_hold_events.v
rtl/hold/hfh_hold_chan.v
rtl/hold/hfh_hold_walk.v
rtl/hold/hfh_hold_offer.v
rtl/hold/hfh_hold_release.v
rtl/hold/hfh_hold_busy.v
rtl/hold/hfh_hold_session.v
rtl/hold/hfh_hold_place.v
rtl/hold/hfh_hold_free.v
rtl/hold/hfh_hold.v
