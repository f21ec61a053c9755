module ery_axi_wr_arb #(
    parameter int unsigned CLIENTS = 3,
    parameter type aw_t = ery_pkg::axi_aw_t,
    parameter type w_t = ery_pkg::axi_w_t,
    parameter type b_t = ery_pkg::axi_b_t,
    parameter logic [CLIENTS-1:0][ery_pkg::AXI_ID_W-1:0] CLIENT_IDS = {
      ery_pkg::AXI_ID_EXPORT, ery_pkg::AXI_ID_READ, ery_pkg::AXI_ID_CPL
    }
) (
    input  logic               clk,
    input  logic               rst_n,
    input  aw_t  [CLIENTS-1:0] client_aw,
    input  logic [CLIENTS-1:0] client_awvalid,
    output logic [CLIENTS-1:0] client_awready,
    input  w_t   [CLIENTS-1:0] client_w,
    input  logic [CLIENTS-1:0] client_wvalid,
    output logic [CLIENTS-1:0] client_wready,
    output b_t                 client_b,
    output logic [CLIENTS-1:0] client_bvalid,
    input  logic [CLIENTS-1:0] client_bready,
    output aw_t                m_aw,
    output logic               m_awvalid,
    input  logic               m_awready,
    output w_t                 m_w,
    output logic               m_wvalid,
    input  logic               m_wready,
    input  b_t                 m_b,
    input  logic               m_bvalid,
    output logic               m_bready
);

  localparam int unsigned INDEX_W = ery_pkg::clog2_min1(CLIENTS);

  if (CLIENTS < 2) begin : g_bad_config
    $error("ery_axi_wr_arb: %0d clients, at least two are needed", CLIENTS);
  end

  logic               locked_q;
  logic [INDEX_W-1:0] owner_q;
  logic               aw_done_q;
  logic [INDEX_W-1:0] last_owner_q;

  logic               pick_valid;
  logic [INDEX_W-1:0] pick;
  logic               active;
  logic [INDEX_W-1:0] owner;
  logic               aw_done;
  logic               aw_free;
  logic               w_free;
  logic               take_aw;
  logic               take_w;
  logic               burst_end;
  logic               owner_awvalid;
  logic               owner_wvalid;
  aw_t                owner_aw;
  w_t                 owner_w;

  logic               awvalid_q;
  aw_t                aw_q;
  logic               wvalid_q;
  w_t                 w_q;
  logic               bready_q;

  // round robin
  // the search starts at the client after the last owner, so every client waits for at most one
  // burst of each other client
  always_comb begin
    logic               later_valid;
    logic [INDEX_W-1:0] later;
    logic               first_valid;
    logic [INDEX_W-1:0] first;
    later_valid = 1'b0;
    later = '0;
    first_valid = 1'b0;
    first = '0;
    for (int unsigned client = 0; client < CLIENTS; client++) begin
      if (client_awvalid[client] && !first_valid) begin
        first_valid = 1'b1;
        first = INDEX_W'(client);
      end
      if (client_awvalid[client] && !later_valid && INDEX_W'(client) > last_owner_q) begin
        later_valid = 1'b1;
        later = INDEX_W'(client);
      end
    end
    pick_valid = first_valid;
    pick = later_valid ? later : first;
  end

  // burst ownership
  // a client keeps the channel from its address until its last data beat, so every burst
  // leaves whole and the data beats follow the addresses in order
  assign active  = locked_q || pick_valid;
  assign owner   = locked_q ? owner_q : pick;
  assign aw_done = locked_q && aw_done_q;

  assign aw_free = !awvalid_q || m_awready;
  assign w_free  = !wvalid_q || m_wready;
  // owner select, written as a mux so that no index passes the last client
  always_comb begin
    owner_awvalid = 1'b0;
    owner_wvalid = 1'b0;
    owner_aw = '0;
    owner_w = '0;
    for (int unsigned client = 0; client < CLIENTS; client++) begin
      if (owner == INDEX_W'(client)) begin
        owner_awvalid = client_awvalid[client];
        owner_wvalid = client_wvalid[client];
        owner_aw = client_aw[client];
        owner_w = client_w[client];
      end
    end
  end

  // a burst starts with its address and first beat together and only into two free registers, so
  // the last beat of the burst before has left or leaves in this cycle
  assign take_aw = active && !aw_done && owner_awvalid && owner_wvalid && aw_free && w_free;
  assign take_w = take_aw || (aw_done && owner_wvalid && w_free);
  assign burst_end = take_w && owner_w.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q     <= 1'b0;
      owner_q      <= '0;
      aw_done_q    <= 1'b0;
      last_owner_q <= INDEX_W'(CLIENTS - 1);
    end else if (burst_end) begin
      locked_q     <= 1'b0;
      aw_done_q    <= 1'b0;
      last_owner_q <= owner;
    end else if (active) begin
      locked_q  <= 1'b1;
      owner_q   <= owner;
      aw_done_q <= aw_done || take_aw;
    end
  end

  for (genvar client = 0; client < CLIENTS; client++) begin : g_client_ready
    assign client_awready[client] = take_aw && (owner == INDEX_W'(client));
    assign client_wready[client]  = take_w && (owner == INDEX_W'(client));
  end

  // output registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
      wvalid_q  <= 1'b0;
    end else begin
      if (take_aw) begin
        awvalid_q <= 1'b1;
      end else if (m_awready) begin
        awvalid_q <= 1'b0;
      end
      if (take_w) begin
        wvalid_q <= 1'b1;
      end else if (m_wready) begin
        wvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_aw) begin
      aw_q <= owner_aw;
    end
    if (take_w) begin
      w_q <= owner_w;
    end
  end

  assign m_aw = aw_q;
  assign m_awvalid = awvalid_q;
  assign m_w = w_q;
  assign m_wvalid = wvalid_q;

  // responses
  // every client reserves room for its responses when it issues a burst, so bready stays high
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign m_bready = bready_q;
  assign client_b = m_b;

  for (genvar client = 0; client < CLIENTS; client++) begin : g_client_b
    assign client_bvalid[client] = m_bvalid && bready_q && (m_b.id == CLIENT_IDS[client]);
  end

`ifndef SYNTHESIS
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_awvalid && !m_awready |=> m_awvalid && $stable(
      m_aw
  ));

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wvalid && !m_wready |=> m_wvalid && $stable(
      m_w
  ));

  owner_kept_within_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      locked_q && !burst_end |=> locked_q && owner_q == $past(
      owner_q
  ));

  for (genvar client = 0; client < CLIENTS; client++) begin : g_client_checks
    client_uses_its_id :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_awvalid[client] |-> client_aw[client].id == CLIENT_IDS[client]);

    client_takes_response :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_bvalid[client] |-> client_bready[client]);
  end

  response_has_owner :
  assert property (@(posedge clk) disable iff (!rst_n) m_bvalid && m_bready |-> $onehot(
      client_bvalid
  ));

  // port bookkeeping: first beats shown less addresses shown, and addresses shown less last beats
  // taken
  logic aw_wait_q;
  logic w_wait_q;
  logic w_mid_q;
  int   lead_q;
  int   owed_q;
  logic aw_new;
  logic w_first_new;
  logic w_end;

  assign aw_new = m_awvalid && !aw_wait_q;
  assign w_first_new = m_wvalid && !w_wait_q && !w_mid_q;
  assign w_end = m_wvalid && m_wready && m_w.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wait_q <= 1'b0;
      w_wait_q  <= 1'b0;
      w_mid_q   <= 1'b0;
      lead_q    <= 0;
      owed_q    <= 0;
    end else begin
      aw_wait_q <= m_awvalid && !m_awready;
      w_wait_q  <= m_wvalid && !m_wready;
      if (m_wvalid && m_wready) begin
        w_mid_q <= !m_w.last;
      end
      lead_q <= lead_q + int'(w_first_new) - int'(aw_new);
      owed_q <= owed_q + int'(aw_new) - int'(w_end);
    end
  end

  first_beat_not_after_address :
  assert property (@(posedge clk) disable iff (!rst_n) aw_new |-> w_first_new || lead_q > 0);

  address_after_earlier_data :
  assert property (@(posedge clk) disable iff (!rst_n) aw_new |-> owed_q <= 0);
`endif

endmodule
