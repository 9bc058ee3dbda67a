package hfh_tb_stage_pkg;
  import hfh_tb_ref_pkg::*;

  // stage events, in the order a message passes them
  localparam int StageParse = 0;
  localparam int StageFrame = 1;
  localparam int StageTake = 2;
  localparam int StageLane = 3;
  localparam int StageQueue = 4;
  localparam int StagePop = 5;
  localparam int Stages = 6;

  // events before hfh_fanout belong to no ring
  localparam int NoRing = 31;

  typedef struct {
    int ring;
    int channel;
    int line;
    longint position;
    longint arrival;
    longint aw_cycle;
  } measured_t;

  typedef struct {
    longint p50;
    longint p999;
    longint max;
  } spread_t;

  bit enabled = 0;
  longint stamp[Stages][longint];
  measured_t measured[$];
  int errors = 0;
  string first_error = "";

  // the results of the last report, for the test's own checks
  spread_t spread[Stages+2];
  int traced = 0;
  int untraced = 0;

  function automatic longint key(input int ring, input int channel, input int line,
                                 input longint position);
    return (longint'(ring & 31) << 59) | (longint'(channel & 63) << 53) |
        (longint'(line & 3) << 51) | (position & ((longint'(1) << 51) - 1));
  endfunction

  function automatic void note(input int stage, input int ring, input int channel, input int line,
                               input longint position, input longint cycle);
    longint k;
    if (!enabled) return;
    k = key(ring, channel, line, position);
    if (!stamp[stage].exists(k)) stamp[stage][k] = cycle;
  endfunction

  function automatic void error(input string what);
    if (!enabled) return;
    if (errors == 0) first_error = what;
    errors++;
  endfunction

  function automatic void record(input int ring, input int channel, input int line,
                                 input longint position, input longint arrival,
                                 input longint aw_cycle);
    if (!enabled) return;
    measured.push_back('{ring, channel, line, position, arrival, aw_cycle});
  endfunction

  // the records that the reference model measured since hfh_top_warmup
  function automatic void take_model();
    for (int i = 0; i < hfh_top_latency_count(); i++) begin
      measured_t entry;
      hfh_top_measured(i, entry.ring, entry.channel, entry.line, entry.position, entry.arrival,
                       entry.aw_cycle);
      measured.push_back(entry);
    end
  endfunction

  function automatic void start();
    clear();
    enabled = 1;
  endfunction

  function automatic void clear();
    for (int s = 0; s < Stages; s++) stamp[s].delete();
    measured.delete();
    errors = 0;
    first_error = "";
  endfunction

  function automatic spread_t spread_of(input longint values[$]);
    spread_t result;
    int index;
    values.sort();
    if (values.size() == 0) return '{-1, -1, -1};
    index = (values.size() * 999) / 1000;
    result.p50 = values[values.size()/2];
    result.p999 = values[index>=values.size()?values.size()-1 : index];
    result.max = values[values.size()-1];
    return result;
  endfunction

  function automatic string stage_name(input int interval);
    case (interval)
      0: return "hfh_rx_parse";
      1: return "hfh_frame";
      2: return "lane arbitration";
      3: return "hfh_seq";
      4: return "hfh_fanout";
      5: return "hfh_sched";
      6: return "hfh_ring to AW";
      default: return "total";
    endcase
  endfunction

  // Each record is split at its stage events, and every interval is summarized. The records
  // whose total reaches the total's p99.9 are averaged per interval to show where the tail sits.
  function automatic void report(input string title);
    longint interval[Stages+2][$];
    longint total[$];
    longint tail_sum[Stages+2];
    int tail_count = 0;
    int backwards = 0;
    longint tail_from;
    traced   = 0;
    untraced = 0;
    for (int i = 0; i < Stages + 2; i++) tail_sum[i] = 0;
    foreach (measured[m]) begin
      measured_t entry = measured[m];
      longint at[Stages+2];
      bit complete = 1;
      at[0] = entry.arrival;
      for (int s = 0; s < Stages; s++) begin
        longint k = key(
            s >= StageQueue ? entry.ring : NoRing, entry.channel, entry.line, entry.position
        );
        if (!stamp[s].exists(k)) begin
          complete = 0;
          break;
        end
        at[s+1] = stamp[s][k];
      end
      if (!complete) begin
        untraced++;
        continue;
      end
      at[Stages+1] = entry.aw_cycle;
      for (int i = 0; i <= Stages; i++) if (at[i+1] < at[i]) backwards++;
      for (int i = 0; i <= Stages; i++) interval[i].push_back(at[i+1] - at[i]);
      total.push_back(entry.aw_cycle - entry.arrival);
      traced++;
    end
    if (backwards > 0) error($sformatf("%0d stage intervals run backwards", backwards));
    for (int i = 0; i <= Stages; i++) spread[i] = spread_of(interval[i]);
    spread[Stages+1] = spread_of(total);
    tail_from = spread[Stages+1].p999;
    foreach (total[n])
    if (total[n] >= tail_from) begin
      tail_count++;
      for (int i = 0; i <= Stages; i++) tail_sum[i] += interval[i][n];
      tail_sum[Stages+1] += total[n];
    end

    $display("stages, %s: %0d records traced, %0d untraced, %0d monitor errors", title, traced,
             untraced, errors);
    if (errors > 0) $display("stages, first monitor error: %s", first_error);
    for (int i = 0; i <= Stages + 1; i++)
    $display(
        "stage %-18s p50 %5d  p99.9 %5d  max %5d  tail mean %5d",
        stage_name(
            i
        ),
        spread[i].p50,
        spread[i].p999,
        spread[i].max,
        tail_count ? tail_sum[i] / tail_count : -1
    );
    $display("stages, tail: %0d records at or above p99.9 %0d of the total", tail_count, tail_from);
  endfunction

endpackage
