module hfh_tb_recov_lines #(
    parameter int Profile = 2,
    parameter int Ring = 5,
    parameter int UdpBase = 35000,
    parameter int GroupOctet = 7,
    parameter int Length = 40,
    parameter int Idle = 160
);
  import hfh_tb_pkg::*;
  import hfh_tb_ref_pkg::*;

  int port_of[64][2];

  function automatic int unsigned group_of(input int channel, input int line);
    return h.ip($sformatf("239.%0d.%0d.%0d", GroupOctet, line, channel));
  endfunction

  // one packet of count messages from first on in the session given, count 0 makes a heartbeat
  function automatic void send(input int channel, input int line, input longint session,
                               input longint first, input int count, input int idle = Idle,
                               input bit mac_error = 0, input int length = Length);
    int port = port_of[channel][line];
    hfh_top_session(channel, session, 16'h0);
    h.mac[port].push(h.packet(
                     port,
                     channel,
                     line,
                     Profile,
                     first,
                     count,
                     length,
                     group_of(
                         channel, line
                     ),
                     UdpBase + channel
                     ), idle, mac_error);
  endfunction

  function automatic void send_range(input int channel, input int line, input longint session,
                                     input longint first, input longint last,
                                     input int per_packet = 5, input int idle = Idle,
                                     input int length = Length);
    for (longint s = first; s <= last; s += per_packet)
    send(channel, line, session, s, s + per_packet - 1 > last ? int'(last - s + 1) : per_packet,
         idle, 0, length);
  endfunction

  // seed, watchdog, reset and power-on, then the profile and the ring of the test
  task automatic bring_up(input longint watchdog, input int ring_size_log2);
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    h.watchdog_limit = watchdog;
    hfh_top_reset();
    hfh_top_shadow(0);
    h.power_on();
    h.flush_ports();
    h.set_profile_mold(Profile);
    h.set_ring(Ring, ring_size_log2);
  endtask

  // port counters and the ring stream, then the end of the test
  task automatic finish();
    for (int p = 0; p < Ports; p++) h.check_port(p);
    h.check_ring(Ring);
    h.finish();
  endtask

  task automatic set_up(input int channel, input int port_a, input int port_b,
                        input int arbitration, input int window, input int urgent = 0);
    port_of[channel][h.LineA] = port_a;
    port_of[channel][h.LineB] = port_b;
    h.map_group(port_a, group_of(channel, h.LineA), UdpBase + channel, channel, h.LineA);
    h.map_group(port_b, group_of(channel, h.LineB), UdpBase + channel, channel, h.LineB);
    h.set_channel(channel, Profile, arbitration, window, h.RecoverNone, 3, 16, 128);
    h.subscribe(Ring, channel, 2, urgent);
  endtask

  // the scenario must have driven the model through what it is meant to show
  function automatic void expect_model(input int channel, input int selector, input string name,
                                       input longint value);
    if (hfh_top_stat(channel, selector) != value)
      fail($sformatf(
           "the model counts %s %0d on channel %0d, the scenario needs %0d",
           name,
           hfh_top_stat(
               channel, selector
           ),
           channel,
           value
           ));
  endfunction

  function automatic void expect_epoch(input int channel, input int epoch);
    if (hfh_top_epoch(channel) != epoch)
      fail($sformatf(
           "the model left channel %0d at epoch %0d, the scenario needs %0d",
           channel,
           hfh_top_epoch(
               channel
           ),
           epoch
           ));
  endfunction

  // Line A loses one packet and line B trails by lag cycles, both starting from idle ports.
  // B's copy fills the gap while A keeps sending at E, so the drain of the held run ends with
  // A's messages still arriving.
  function automatic void fill_behind(input int channel, input longint session, input longint first,
                                      input int packets, input int lost, input int lag,
                                      input int idle, input int per_packet = 5,
                                      input int length = 24);
    int port_a = port_of[channel][h.LineA];
    int port_b = port_of[channel][h.LineB];
    h.mac[port_a].wire_free = (h.cycle + 20) * WireUnitsPerCycle;
    h.mac[port_b].wire_free = (h.cycle + 20 + lag) * WireUnitsPerCycle;
    for (int k = 0; k < packets; k++) begin
      longint s = first + longint'(k) * per_packet;
      if (k != lost) send(channel, h.LineA, session, s, per_packet, idle, 0, length);
      send(channel, h.LineB, session, s, per_packet, idle, 0, length);
    end
  endfunction

endmodule
