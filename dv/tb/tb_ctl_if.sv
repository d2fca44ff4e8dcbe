// Testbench control, memory knobs and traffic counts

interface tb_ctl_if (
    input logic clk
);

  // Block reset and interrupt
  logic                  rst;
  logic                  irq;

  // Read memory knobs
  int unsigned           rd_latency;
  int unsigned           rd_gap_percent;
  int unsigned           ar_ready_percent;
  logic                  ar_hold;
  int                    rd_error_burst;
  int unsigned           rd_error_beat;
  logic            [1:0] rd_error_resp;
  int                    rd_error_alpha_burst;
  int                    rd_error_second_burst;
  int                    rd_error_proxy_burst;

  // Write memory knobs
  int unsigned           aw_ready_percent;
  int unsigned           w_ready_percent;
  logic                  aw_hold;
  logic                  w_hold;
  logic                  b_hold;
  int                    wr_error_burst;
  int                    wr_error_proxy_burst;
  logic            [1:0] wr_error_resp;
  int unsigned           b_latency;

  // Scheduled handshakes. A watched write response (one of the burst that holds
  // b_watch_addr, or any error response) and the read error beat are presented
  // no earlier than their release cycle, and the waiting flags say that one is
  // held, ready, with nothing ahead of it.
  longint unsigned       b_watch_addr;
  longint unsigned       b_release;
  logic                  b_watch_waiting;
  longint unsigned       b_watch_cycle;
  longint unsigned       b_last_cycle;
  longint unsigned       rd_error_release;
  logic                  rd_error_waiting;
  longint unsigned       rd_error_cycle;

  // Traffic counts since reset, from the memories
  longint unsigned       cycle = 0;
  int unsigned           ar_count;
  int unsigned           r_beats;
  int unsigned           r_bursts;
  int unsigned           rd_outstanding;
  int unsigned           aw_count;
  int unsigned           w_beats;
  int unsigned           b_count;
  longint unsigned       b_last_due;
  int unsigned           b_pending;
  int unsigned           wr_outside;
  int unsigned           protocol_errors;
  int unsigned           alpha_ar_count;
  int unsigned           alpha_r_beats;
  int unsigned           alpha_errors;

  // Reads of the second coded field of interlaced frames, and the field changes
  // met with bursts of the first field still outstanding
  int unsigned           second_ar_count;
  int unsigned           second_r_beats;
  int unsigned           second_errors;
  int unsigned           field_changes;
  int unsigned           field_changes_in_flight;

  // Proxy pass reads, and the proxy passes whose first read was seen
  int unsigned           proxy_ar_count;
  int unsigned           proxy_r_beats;
  int unsigned           proxy_errors;
  int unsigned           proxy_passes;

  // Proxy planes of every submitted proxy descriptor, one entry a plane, from the
  // register writes. Each line holds exactly line bytes of samples at its stride.
  longint unsigned       proxy_plane_low    [$];
  longint unsigned       proxy_plane_stride [$];
  longint unsigned       proxy_plane_bytes  [$];
  longint unsigned       proxy_plane_lines  [$];
  longint unsigned       proxy_plane_key    [$];

  // Proxy picture writes, bytes by proxy luma address, and the events the cover points want
  int unsigned           proxy_aw_count;
  int unsigned           proxy_w_beats;
  int unsigned           proxy_stray_bytes;
  int unsigned           proxy_splits;
  int unsigned           proxy_tile_crossings;
  int unsigned           proxy_partial_beats;
  int unsigned           proxy_aw_stalls;
  int unsigned           proxy_w_stalls;
  longint unsigned       proxy_written      [longint unsigned];
  // Proxy tile lines written as two bursts split at a 4 KB page, by proxy plane address
  int unsigned           proxy_plane_splits [longint unsigned];

  // Read beats of each submitted descriptor, keyed by its luma plane address
  longint unsigned       read_beats         [longint unsigned];
  longint unsigned       read_expected      [longint unsigned];
  int unsigned           read_submits       [longint unsigned];

  // Outcome of each checked descriptor, for the cover points
  int unsigned           result_count;
  logic            [3:0] result_code;
  logic                  result_alpha;
  logic            [1:0] result_field_mode;
  logic            [3:0] result_format;
  int                    result_case;
  logic                  result_proxy;
  logic            [2:0] result_proxy_bits;

  // Signals the tests wait on
  logic                  arvalid;
  logic                  awvalid;
  logic                  awready;
  logic                  wvalid;
  logic                  wready;

  // Clock edges with rst high, and those at which an output that reset must hold low was high
  int unsigned           reset_edges;
  int unsigned           reset_loud_edges;
  logic            [7:0] reset_loud_outputs;
  longint unsigned       reset_loud_cycle;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

endinterface
