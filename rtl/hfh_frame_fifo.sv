module hfh_frame_fifo #(
    parameter type data_t = logic,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned BANKS = 1,
    localparam int unsigned AddrW = $clog2(DEPTH),
    localparam int unsigned PtrW = AddrW + 1
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  write_i     [2],
    input  data_t write_data_i[2],
    input  logic  commit_i,
    input  logic  rollback_i,
    output logic  out_valid_o,
    output data_t out_o,
    input  logic  out_ready_i,
    output logic  room_o      [2]
);

  localparam int unsigned BankBits = $clog2(BANKS);
  localparam int unsigned BankDepth = DEPTH / BANKS;
  localparam int unsigned BankAddrW = AddrW - BankBits;
  localparam int unsigned Width = $bits(data_t);

  // entries [read, commit) are visible, [commit, write) wait for commit or rollback
  logic  [PtrW-1:0] write_q;
  logic  [PtrW-1:0] commit_q;
  logic  [PtrW-1:0] read_q;
  logic  [PtrW-1:0] written;
  logic  [PtrW-1:0] write_next;
  logic  [PtrW-1:0] read_next;
  logic             out_valid_q;
  data_t            out_q;
  logic             held_q;
  logic             held_bank_q;
  logic             pop;
  logic             out_free;
  logic             take;
  logic             bypass;
  logic             read;
  logic             read_bank;

  function automatic logic bank_of(logic pointer_lsb);
    return (BANKS > 1) && pointer_lsb;
  endfunction

  assign written = write_q + PtrW'(write_i[0]) + PtrW'(write_i[0] && write_i[1]);
  assign write_next = rollback_i ? commit_q : written;

  // the RAM output register holds one read entry until the output register frees up
  assign pop = out_valid_q && out_ready_i;
  assign out_free = !out_valid_q || pop;
  assign take = out_free && held_q;
  assign read = (commit_q != read_q) && (!held_q || take);
  assign read_bank = bank_of(read_q[0]);

  // an entry committed in the cycle it is written goes straight out when nothing is ahead
  assign bypass = out_free && !held_q && (commit_q == read_q) && (write_q == commit_q)
      && write_i[0] && commit_i && !rollback_i;

  assign read_next = read_q + PtrW'(read) + PtrW'(bypass);

  // memory banks, consecutive entries alternate between banks
  logic [Width-1:0] bank_data[BANKS];

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    localparam bit Bank = bank[0];
    logic                 bank_write;
    logic [BankAddrW-1:0] bank_write_addr;
    logic [    Width-1:0] bank_write_data;
    logic [     PtrW-1:0] pointer;

    always_comb begin
      bank_write = 1'b0;
      bank_write_addr = '0;
      bank_write_data = '0;
      for (int unsigned k = 0; k < 2; k++) begin
        pointer = write_q + PtrW'(k);
        if (write_i[k] && !rollback_i && (bank_of(pointer[0]) == Bank)) begin
          bank_write = 1'b1;
          bank_write_addr = BankAddrW'(pointer >> BankBits);
          bank_write_data = write_data_i[k];
        end
      end
    end

    hfh_ram_1r1w #(
        .DEPTH(BankDepth),
        .WIDTH(Width)
    ) u_ram (
        .clk_i       (clk_i),
        .write_i     (bank_write),
        .write_addr_i(bank_write_addr),
        .write_data_i(bank_write_data),
        .read_i      (read && (read_bank == Bank)),
        .read_addr_i (BankAddrW'(read_q >> BankBits)),
        .read_data_o (bank_data[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      commit_q <= '0;
      read_q <= '0;
      out_valid_q <= 1'b0;
      held_q <= 1'b0;
      held_bank_q <= 1'b0;
    end else begin
      write_q <= write_next;
      if (commit_i) begin
        commit_q <= written;
      end
      read_q <= read_next;
      out_valid_q <= take || bypass || (out_valid_q && !pop);
      if (read) begin
        held_q <= 1'b1;
        held_bank_q <= read_bank;
      end else if (take) begin
        held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      out_q <= data_t'(bank_data[held_bank_q]);
    end else if (bypass) begin
      out_q <= write_data_i[0];
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;

  // Room for one or two more writes, committed or not, is taken from the registered pointers.
  // An entry read in this cycle still counts as used, which keeps the read handshake out of the
  // full check.
  logic [PtrW-1:0] used;

  assign used = write_q - read_q;
  assign room_o[0] = used < PtrW'(DEPTH);
  assign room_o[1] = used < PtrW'(DEPTH - 1);

`ifndef SYNTHESIS
  banks_a :
  assert property (@(posedge clk_i) (BANKS == 1 || BANKS == 2) && (DEPTH % BANKS == 0)
      && (DEPTH == (1 << AddrW)));

  second_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_i[1] |-> write_i[0] && (BANKS == 2));

  overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_i[0] && !rollback_i |-> written - read_next <= PtrW'(DEPTH));

  commit_rollback_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_i && rollback_i));

  out_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ));
`endif

endmodule
