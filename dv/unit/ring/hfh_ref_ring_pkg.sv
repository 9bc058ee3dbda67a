package hfh_ref_ring_pkg;

  // record layout
  import "DPI-C" function int hfh_ref_record_payload(
    input int kind,
    input int length
  );
  import "DPI-C" function int hfh_ref_record_bytes(
    input int kind,
    input int length
  );
  import "DPI-C" function int hfh_ref_item_flits(
    input int kind,
    input int length
  );

  // item under construction
  import "DPI-C" function void hfh_ref_item_begin(
    input int kind,
    input int line,
    input int channel,
    input int epoch,
    input int index,
    input longint timestamp,
    input longint position,
    input longint position_last,
    input int length,
    input int packet_mode,
    input int first,
    input int last,
    input int delivery_drop
  );
  import "DPI-C" function void hfh_ref_item_data(
    input int word,
    input longint value
  );
  import "DPI-C" function void hfh_ref_item_tag(input longint tag);
  import "DPI-C" function void hfh_ref_item_packet_flits(input int flits);

  // ring writer
  import "DPI-C" function void hfh_ref_ring_reset(
    input int ring,
    input int size_log2
  );
  import "DPI-C" function void hfh_ref_ring_push(
    input int ring,
    input int lane,
    input int urgent
  );
  import "DPI-C" function int hfh_ref_ring_pending(
    input int ring,
    input int lane
  );
  import "DPI-C" function int unsigned hfh_ref_ring_write_pointer(input int ring);
  import "DPI-C" function int hfh_ref_ring_fits(
    input int size_log2,
    input int unsigned write,
    input int unsigned read,
    input int bytes
  );
  import "DPI-C" function int hfh_ref_ring_marker(
    input int ring,
    input int unsigned offset
  );
  import "DPI-C" function int hfh_ref_ring_record(
    input int ring,
    input int lane,
    input int unsigned offset
  );
  import "DPI-C" function longint hfh_ref_ring_word(
    input int ring,
    input int word
  );
  import "DPI-C" function longint hfh_ref_ring_writeback(
    input int ring,
    input int unsigned pointer
  );

  // fanout queues
  import "DPI-C" function void hfh_ref_fanout_reset(
    input int rings,
    input int channels,
    input int queue_flits
  );
  import "DPI-C" function void hfh_ref_fanout_subscribe(
    input int channel,
    input int ring_mask,
    input longint urgent_low,
    input longint urgent_high
  );
  import "DPI-C" function void hfh_ref_fanout_ring_size(
    input int ring,
    input int size_log2
  );
  import "DPI-C" function void hfh_ref_fanout_enable(
    input int ring,
    input int enable
  );
  import "DPI-C" function void hfh_ref_fanout_channel_disable(input int channel);
  import "DPI-C" function int hfh_ref_fanout_item(input int lane);
  import "DPI-C" function int hfh_ref_fanout_need(input int ring);
  import "DPI-C" function int hfh_ref_fanout_commit(
    input int ring,
    input int accept
  );
  import "DPI-C" function longint hfh_ref_fanout_drops(
    input int ring,
    input int lane
  );
  import "DPI-C" function int hfh_ref_fanout_items(
    input int ring,
    input int lane
  );
  import "DPI-C" function int hfh_ref_fanout_flits(
    input int ring,
    input int lane
  );
  import "DPI-C" function int hfh_ref_fanout_urgent(input int ring);
  import "DPI-C" function int hfh_ref_fanout_head_bytes(
    input int ring,
    input int lane
  );
  import "DPI-C" function int hfh_ref_fanout_head_flits(
    input int ring,
    input int lane
  );
  import "DPI-C" function int hfh_ref_fanout_reserved(
    input int ring,
    input int lane
  );
  import "DPI-C" function int hfh_ref_fanout_next_bytes(
    input int ring,
    input int lane
  );
  import "DPI-C" function int hfh_ref_fanout_pop(
    input int ring,
    input int lane
  );
  import "DPI-C" function int hfh_ref_flit_sop();
  import "DPI-C" function int hfh_ref_flit_eop();
  import "DPI-C" function int hfh_ref_flit_urgent();
  import "DPI-C" function int hfh_ref_flit_kind();
  import "DPI-C" function int hfh_ref_flit_line();
  import "DPI-C" function int hfh_ref_flit_channel();
  import "DPI-C" function int hfh_ref_flit_epoch();
  import "DPI-C" function int hfh_ref_flit_item_index();
  import "DPI-C" function int hfh_ref_flit_length();
  import "DPI-C" function int hfh_ref_flit_packet_mode();
  import "DPI-C" function int hfh_ref_flit_first();
  import "DPI-C" function int hfh_ref_flit_last();
  import "DPI-C" function int hfh_ref_flit_delivery_drop();
  import "DPI-C" function int hfh_ref_flit_made_here();
  import "DPI-C" function longint hfh_ref_flit_timestamp();
  import "DPI-C" function longint hfh_ref_flit_tag();
  import "DPI-C" function longint hfh_ref_flit_position();
  import "DPI-C" function longint hfh_ref_flit_position_last();
  import "DPI-C" function int hfh_ref_flit_data_bytes();
  import "DPI-C" function longint hfh_ref_flit_data(input int word);

  // scheduler token buckets
  import "DPI-C" function void hfh_ref_sched_reset(input int urgent_rate);
  import "DPI-C" function void hfh_ref_sched_rates(
    input int ring,
    input int min_rate,
    input int urgent_rate
  );
  import "DPI-C" function void hfh_ref_sched_tick();
  import "DPI-C" function void hfh_ref_sched_served(
    input int ring,
    input int bytes,
    input int urgent
  );
  import "DPI-C" function longint hfh_ref_sched_urgent_bucket(input int ring);
  import "DPI-C" function longint hfh_ref_sched_min_bucket(input int ring);

  // host side contiguity of records per channel and ring
  import "DPI-C" function void hfh_ref_store_reset();
  import "DPI-C" function void hfh_ref_store_urgent(
    input int channel,
    input int ring,
    input int kinds
  );
  import "DPI-C" function void hfh_ref_store_item();
  import "DPI-C" function int hfh_ref_store_record(
    input int ring,
    input longint header,
    input longint position,
    input longint position_last
  );
  import "DPI-C" function longint hfh_ref_store_word(input int word);
  import "DPI-C" function longint hfh_ref_store_tag();

  // host side for every kind, with packet sequencing and epochs
  import "DPI-C" function void hfh_ref_store_keep();
  import "DPI-C" function void hfh_ref_store_ring_enable(input int ring);
  import "DPI-C" function void hfh_ref_store_restart(
    input int channel,
    input int ring
  );
  import "DPI-C" function int hfh_ref_store_next(
    input int ring,
    input longint header,
    input longint position,
    input longint position_last
  );

endpackage
