module ery_axi_wr_arb_props #(
    localparam int unsigned CLIENTS = 3,
    localparam int unsigned ID_W = ery_pkg::AXI_ID_W,
    localparam int unsigned INDEX_W = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic [CLIENTS-1:0] client_awvalid,
    input logic [CLIENTS-1:0] client_wvalid,
    input logic [CLIENTS-1:0] client_wlast,
    input logic [CLIENTS-1:0] client_bready,
    input logic               m_awready,
    input logic               m_wready,
    input logic               m_bvalid,
    input logic [   ID_W-1:0] m_bid
);

  localparam logic [CLIENTS-1:0][ID_W-1:0] CLIENT_IDS = {
    ery_pkg::AXI_ID_EXPORT, ery_pkg::AXI_ID_READ, ery_pkg::AXI_ID_CPL
  };
  localparam int unsigned LEAD_MAX = 3;
  localparam int unsigned OUT_W = 3;
  localparam int unsigned PORT_COUNT_W = 3;

  // each address and data beat carries its client's index, which the bus does not see
  typedef struct packed {
    logic [ID_W-1:0]    id;
    logic [INDEX_W-1:0] client;
  } aw_t;

  typedef struct packed {
    logic [INDEX_W-1:0] client;
    logic               last;
  } w_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
  } b_t;

  aw_t  [CLIENTS-1:0] client_aw;
  w_t   [CLIENTS-1:0] client_w;
  logic [CLIENTS-1:0] client_awready;
  logic [CLIENTS-1:0] client_wready;
  b_t                 client_b;
  logic [CLIENTS-1:0] client_bvalid;
  aw_t                m_aw;
  logic               m_awvalid;
  w_t                 m_w;
  logic               m_wvalid;
  b_t                 m_b;
  logic               m_bready;

  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    assign client_aw[client] = '{id: CLIENT_IDS[client], client: INDEX_W'(client)};
    assign client_w[client]  = '{client: INDEX_W'(client), last: client_wlast[client]};
  end

  assign m_b = '{id: m_bid, resp: 2'd0};

  ery_axi_wr_arb #(
      .CLIENTS   (CLIENTS),
      .aw_t      (aw_t),
      .w_t       (w_t),
      .b_t       (b_t),
      .CLIENT_IDS(CLIENT_IDS)
  ) u_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .client_aw     (client_aw),
      .client_awvalid(client_awvalid),
      .client_awready(client_awready),
      .client_w      (client_w),
      .client_wvalid (client_wvalid),
      .client_wready (client_wready),
      .client_b      (client_b),
      .client_bvalid (client_bvalid),
      .client_bready (client_bready),
      .m_aw          (m_aw),
      .m_awvalid     (m_awvalid),
      .m_awready     (m_awready),
      .m_w           (m_w),
      .m_wvalid      (m_wvalid),
      .m_wready      (m_wready),
      .m_b           (m_b),
      .m_bvalid      (m_bvalid),
      .m_bready      (m_bready)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // clients hold valid and data until taken and take their responses, and the subordinate
  // answers only bursts whose address it has taken, with their id
  logic [CLIENTS-1:0] aw_wait_q;
  logic [CLIENTS-1:0] w_wait_q;
  logic [CLIENTS-1:0] wlast_q;
  logic [  OUT_W-1:0] outstanding_q[CLIENTS];
  logic [CLIENTS-1:0] b_id_match;

  for (genvar client = 0; client < CLIENTS; client++) begin : g_env
    assign b_id_match[client] = (m_bid == CLIENT_IDS[client]);

    always_comb begin
      if (started_q) begin
        assume (!aw_wait_q[client] || client_awvalid[client]);
        assume (!w_wait_q[client] || (client_wvalid[client]
            && client_wlast[client] == wlast_q[client]));
        assume (!client_bvalid[client] || client_bready[client]);
        assume (!(m_bvalid && b_id_match[client]) || outstanding_q[client] != '0);
        assume (outstanding_q[client] != '1);
      end
    end
  end

  always_comb begin
    if (started_q) begin
      assume (!m_bvalid || b_id_match != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_wait_q <= '0;
      w_wait_q  <= '0;
      for (int client = 0; client < CLIENTS; client++) begin
        outstanding_q[client] <= '0;
      end
    end else begin
      aw_wait_q <= client_awvalid & ~client_awready;
      w_wait_q  <= client_wvalid & ~client_wready;
      for (int client = 0; client < CLIENTS; client++) begin
        outstanding_q[client] <= outstanding_q[client]
            + OUT_W'(m_awvalid && m_awready && m_aw.client == INDEX_W'(client))
            - OUT_W'(m_bvalid && m_bready && b_id_match[client]);
      end
    end
    wlast_q <= client_wlast;
  end

  // order of bursts on the address and data channels: the channel that runs ahead queues the
  // clients of its bursts, and the other one must follow them in that order
  logic               lead_w_q;
  logic [        2:0] lead_count_q;
  logic [INDEX_W-1:0] lead_q       [LEAD_MAX];
  logic               aw_take;
  logic               w_end;
  logic               w_mid_q;
  logic [INDEX_W-1:0] w_client_q;

  assign aw_take = m_awvalid && m_awready;
  assign w_end   = m_wvalid && m_wready && m_w.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_count_q <= '0;
      lead_w_q     <= 1'b0;
      w_mid_q      <= 1'b0;
    end else begin
      if (aw_take && w_end) begin
        if (lead_count_q != '0) begin
          for (int i = 0; i + 1 < LEAD_MAX; i++) begin
            lead_q[i] <= lead_q[i+1];
          end
          lead_q[lead_count_q-1] <= lead_w_q ? m_w.client : m_aw.client;
        end
      end else if (aw_take || w_end) begin
        if (lead_count_q == '0 || lead_w_q == w_end) begin
          lead_q[lead_count_q] <= w_end ? m_w.client : m_aw.client;
          lead_count_q <= lead_count_q + 1'b1;
          lead_w_q <= w_end;
        end else begin
          for (int i = 0; i + 1 < LEAD_MAX; i++) begin
            lead_q[i] <= lead_q[i+1];
          end
          lead_count_q <= lead_count_q - 1'b1;
        end
      end
      if (m_wvalid && m_wready) begin
        w_mid_q <= !m_w.last;
      end
    end
    if (m_wvalid && m_wready && !w_mid_q) begin
      w_client_q <= m_w.client;
    end
  end

  logic [INDEX_W-1:0] follow;
  logic               follow_valid;
  logic [INDEX_W-1:0] follow_client;

  // the burst that closes the oldest queued one, and the client it must have
  always_comb begin
    follow_valid = 1'b0;
    follow_client = '0;
    follow = (lead_count_q != '0) ? lead_q[0] : '0;
    if (aw_take && w_end && lead_count_q == '0) begin
      follow_valid = 1'b1;
      follow_client = m_w.client;
      follow = m_aw.client;
    end else if (lead_count_q != '0 && ((aw_take && lead_w_q) || (w_end && !lead_w_q))) begin
      follow_valid  = 1'b1;
      follow_client = lead_w_q ? m_aw.client : m_w.client;
    end
  end

  // port rules: first beats shown less addresses shown, and addresses shown less last beats taken
  logic                           m_aw_wait_q;
  logic                           m_w_wait_q;
  logic signed [PORT_COUNT_W-1:0] port_lead_q;
  logic signed [PORT_COUNT_W-1:0] port_owed_q;
  logic                           aw_new;
  logic                           w_first_new;

  assign aw_new = m_awvalid && !m_aw_wait_q;
  assign w_first_new = m_wvalid && !m_w_wait_q && !w_mid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_aw_wait_q <= 1'b0;
      m_w_wait_q  <= 1'b0;
      port_lead_q <= '0;
      port_owed_q <= '0;
    end else begin
      m_aw_wait_q <= m_awvalid && !m_awready;
      m_w_wait_q  <= m_wvalid && !m_wready;
      port_lead_q <= port_lead_q + PORT_COUNT_W'(w_first_new) - PORT_COUNT_W'(aw_new);
      port_owed_q <= port_owed_q + PORT_COUNT_W'(aw_new) - PORT_COUNT_W'(w_end);
    end
  end

  // reachability, for the cover run: an address taken after all of its burst's data, while a burst
  // of another client awaits its response
  always_comb begin
    if (rst_n) begin
      address_after_its_data :
      cover (follow_valid && lead_count_q == 3'd1 && lead_w_q && outstanding_q[2] != '0
          && m_aw.client != 2'd2);
    end
  end

  always_comb begin
    if (rst_n) begin
      // the data bursts leave in the order of their addresses
      data_in_address_order : assert (!follow_valid || follow_client == follow);

      // the two channels are never more than one burst apart
      channels_close : assert (lead_count_q < 3'd2);

      // every beat of a burst comes from the client of its first beat
      burst_from_one_client :
      assert (!(m_wvalid && m_wready && w_mid_q) || m_w.client == w_client_q);

      // a response goes to the client that owns its id, and only to that one
      response_to_its_client : assert (!(m_bvalid && m_bready) || client_bvalid == b_id_match);

      response_always_taken : assert (!m_bvalid || m_bready || !started_q);

      // the first beat of a burst is shown no later than its address
      first_beat_not_after_address : assert (!aw_new || w_first_new || port_lead_q > 0);

      // a new address only after the last beat of every burst before it was taken
      address_after_earlier_data : assert (!aw_new || port_owed_q <= 0);

      // neither channel runs a burst ahead of the other
      one_burst_at_a_time :
      assert (port_lead_q >= 0 && port_lead_q <= 1 && port_owed_q >= -1 && port_owed_q <= 1);
    end
  end

endmodule
