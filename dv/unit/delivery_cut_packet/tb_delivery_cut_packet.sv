`timescale 1ns / 1ps

module tb_delivery_cut_packet;
  import hfh_pkg::*;
  import hfh_ref_ring_pkg::*;
  import hfh_tb_host_pkg::*;

  localparam int Channel = 0;
  localparam int Lane = 0;
  localparam int Ring = 0;
  localparam int Declared = 40;
  localparam int CutAfter = 12;
  localparam int CutPackets = 8;

  hfh_tb_delivery #(.CFG(HFH_CFG_FULL)) bench ();

  logic [63:0] packet = 64'd100;
  int sent_in_packet[longint];
  bit must_deliver[longint];
  int read_in_packet[longint];
  longint allowed_drops = 0;

  function automatic longint key_of(input int epoch, input logic [63:0] number);
    return (longint'(epoch) << 48) | longint'(number[47:0]);
  endfunction

  function automatic hfh_item_t packet_message(input int index, input int declared,
                                               input int length);
    hfh_item_t item = '0;
    int flits = length <= 64 ? 1 : (length + 63) / 64;
    item.kind = KIND_MESSAGE;
    item.channel = ChannelW'(Channel);
    item.line = LINE_A;
    item.position = packet;
    item.index = IndexW'(index);
    item.timestamp = bench.random64();
    item.length = LengthW'(length);
    item.epoch = bench.epoch_of[Channel];
    item.packet_mode = 1'b1;
    item.first_in_packet = index == 0;
    item.last_in_packet = index == declared - 1;
    item.packet_flits = index == 0 ? PacketFlitsW'(declared * flits) : '0;
    return item;
  endfunction

  // a packet of declared messages of which the first count go out, its flit bound on the
  // first item; a cut packet is followed by the GAP record sequencing makes for it
  task automatic send_packet(input int declared, input int count, input int length, input bit must);
    int flits = length <= 64 ? 1 : (length + 63) / 64;
    longint key = key_of(int'(bench.epoch_of[Channel]), packet);
    for (int i = 0; i < count; i++) void'(bench.send(Lane, packet_message(i, declared, length)));
    sent_in_packet[key] = count;
    if (must) must_deliver[key] = 1'b1;
    packet++;
  endtask

  task automatic send_lost_gap(input logic [63:0] number);
    hfh_item_t item = '0;
    item.kind = KIND_GAP;
    item.channel = ChannelW'(Channel);
    item.line = LINE_BLOCK;
    item.position = number;
    item.position_last = number;
    item.timestamp = bench.random64();
    item.length = LengthW'(8);
    item.epoch = bench.epoch_of[Channel];
    item.packet_mode = 1'b1;
    void'(bench.send(Lane, item));
  endtask

  task automatic send_session(input logic [63:0] first);
    hfh_item_t item = '0;
    item.kind = KIND_SESSION;
    item.channel = ChannelW'(Channel);
    item.line = LINE_BLOCK;
    item.position = first;
    item.timestamp = bench.random64();
    item.length = LengthW'(10);
    item.epoch = bench.epoch_of[Channel] + 8'd1;
    item.packet_mode = 1'b1;
    void'(bench.send(Lane, item));
    bench.epoch_of[Channel] = item.epoch;
    packet = first;
  endtask

  // waits until the ring has written every item sent, so its queues are empty
  task automatic wait_written();
    int waited = 0;
    while (!bench.lane_idle(
        Lane
    ) || bench.records[Ring] < bench.sent[Ring] - bench.drops[Ring]) begin
      bench.wait_cycles(1);
      if (++waited > 20000) bench.fail("the ring stopped writing records");
    end
  endtask

  // each packet starts at an empty queue, which holds any packet of at most 128 flits
  task automatic full_packets(input int count, input int messages, input int length);
    for (int p = 0; p < count; p++) begin
      wait_written();
      send_packet(messages, messages, length, 1);
    end
  endtask

  // records of each packet that the host read
  task automatic collect();
    while (bench.found_log[Ring].size() > 0) begin
      found_t entry = bench.found_log[Ring].pop_front();
      void'(bench.found_cover[Ring].pop_front());
      if (entry.kind != KIND_MESSAGE) continue;
      read_in_packet[key_of(entry.epoch, 64'(entry.position))]++;
    end
  endtask

  task automatic drain(input string phase);
    bench.settle(20000);
    collect();
    if (bench.drops[Ring] != allowed_drops)
      bench.fail(
          $sformatf(
          "%s: %0d items dropped while the ring had room", phase, bench.drops[Ring] - allowed_drops
          ));
    $display("%s: delivered, no drop", phase);
  endtask

  initial begin
    int seed;
    int checked = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    bench.watchdog = 400000;
    bench.start(seed);
    bench.host.mode = CheckNext;
    bench.keep_log  = 1;
    bench.setup_ring(Ring, 16, 1, 1, 0);
    bench.enable_ring(Ring);
    bench.subscribe(Channel, Ring, 8'h00);
    bench.wait_cycles(4);

    // packets cut after 12 of 40 messages, each reserving its 40 flits
    for (int p = 0; p < CutPackets; p++) begin
      automatic logic [63:0] number = packet;
      send_packet(Declared, CutAfter, 24, 1);
      send_lost_gap(number);
    end
    drain("cut packets");

    // full-size packets must still fit the queue
    full_packets(6, Declared, 24);
    drain("full packets after cut packets");

    // packets of 120 and 128 flits into an empty queue
    full_packets(1, 30, 256);
    drain("packet of 120 flits");
    full_packets(1, 32, 200);
    drain("packet of 128 flits");

    // a packet of 100 flits with two-flit messages of another channel between its own;
    // those may be dropped, the packet must arrive whole
    wait_written();
    bench.subscribe(2, Ring, 8'h00);
    begin
      automatic longint key = key_of(int'(bench.epoch_of[Channel]), packet);
      automatic longint drops_before = bench.drops[Ring];
      for (int i = 0; i < 25; i++) begin
        void'(bench.send(Lane, packet_message(i, 25, 200)));
        void'(bench.send(Lane, bench.message(2, 128)));
      end
      sent_in_packet[key] = 25;
      must_deliver[key]   = 1'b1;
      packet++;
      bench.settle(20000);
      collect();
      $display("packet of 100 flits between other items: %0d items of the other channel dropped",
               bench.drops[Ring] - drops_before);
      bench.unsubscribe(2, Ring);
      allowed_drops = bench.drops[Ring];
    end

    // a session change in mid-packet
    send_packet(Declared, 6, 24, 1);
    send_session(64'd50000);
    full_packets(4, Declared, 24);
    drain("session change in mid-packet");

    // the ring leaves the channel's mask in mid-packet and joins again after it
    begin
      automatic longint key = key_of(int'(bench.epoch_of[Channel]), packet);
      send_packet(Declared, 10, 24, 0);
      bench.wait_cycles(60);
      bench.unsubscribe(Channel, Ring);
      packet--;
      for (int i = 10; i < Declared; i++) begin
        automatic hfh_item_t item = '0;
        item.kind = KIND_MESSAGE;
        item.channel = ChannelW'(Channel);
        item.line = LINE_A;
        item.position = packet;
        item.index = IndexW'(i);
        item.timestamp = bench.random64();
        item.length = LengthW'(24);
        item.epoch = bench.epoch_of[Channel];
        item.packet_mode = 1'b1;
        item.last_in_packet = i == Declared - 1;
        void'(bench.send(Lane, item));
      end
      packet++;
      sent_in_packet.delete(key);
      // the host reads what the ring got before it left, so the new start is known
      bench.settle(20000);
      collect();
      bench.subscribe(Channel, Ring, 8'h00);
      hfh_ref_store_restart(Channel, Ring);
      full_packets(4, Declared, 24);
      drain("ring left the mask in mid-packet");
    end

    // the ring is disabled in mid-packet and enabled again after it
    begin
      automatic longint key = key_of(int'(bench.epoch_of[Channel]), packet);
      send_packet(Declared, 10, 24, 0);
      bench.wait_cycles(60);
      bench.disable_ring(Ring);
      packet--;
      for (int i = 10; i < Declared; i++) begin
        automatic hfh_item_t item = '0;
        item.kind = KIND_MESSAGE;
        item.channel = ChannelW'(Channel);
        item.line = LINE_A;
        item.position = packet;
        item.index = IndexW'(i);
        item.timestamp = bench.random64();
        item.length = LengthW'(24);
        item.epoch = bench.epoch_of[Channel];
        item.packet_mode = 1'b1;
        item.last_in_packet = i == Declared - 1;
        void'(bench.send(Lane, item));
      end
      packet++;
      while (!bench.lane_idle(Lane)) bench.wait_cycles(1);
      bench.wait_cycles(20);
      // records read before the disable belong to the old ring contents
      collect();
      sent_in_packet.delete(key);
      read_in_packet.delete(key);
      bench.enable_ring(Ring);
      allowed_drops = 0;
      full_packets(4, Declared, 24);
      drain("ring disabled in mid-packet");
    end

    bench.check_counts(Ring);

    // every packet arrives whole or not at all, and those the ring had room for arrive
    foreach (sent_in_packet[k]) begin
      automatic int got = read_in_packet.exists(k) ? read_in_packet[k] : 0;
      if (got != 0 && got != sent_in_packet[k])
        bench.fail($sformatf(
                   "packet %0d of epoch %0d: %0d of its %0d messages reached the ring",
                   k & 48'hffff_ffff_ffff,
                   k >> 48,
                   got,
                   sent_in_packet[k]
                   ));
      if (must_deliver.exists(k) && got != sent_in_packet[k])
        bench.fail($sformatf(
                   "packet %0d of epoch %0d: %0d of its %0d messages reached the ring",
                   k & 48'hffff_ffff_ffff,
                   k >> 48,
                   got,
                   sent_in_packet[k]
                   ));
      checked++;
    end
    $display("%0d packets checked whole, %0d records read", checked, bench.host.records_read[Ring]);
    bench.finish();
  end

endmodule
