// Stale-channel detection from the header records of the four lines.

module hfh_csr_stale (
    clk,
    rst_n,
    stale_timeout,
    timeout_write,
    hdr_valid,
    hdr_channel,
    chan_stale,
    stale_set
);

  `include "hfh_defs.vh"
  `include "hfh_regs.vh"

  localparam STAMP_W = HFH_STALE_TIMEOUT_W;

  input wire clk;
  input wire rst_n;
  input wire [STAMP_W-1:0] stale_timeout;
  input wire timeout_write;  // STALE_TIMEOUT written in this cycle
  input wire [HFH_LINES-1:0] hdr_valid;
  input wire [HFH_LINES*HFH_CH_W-1:0] hdr_channel;
  output wire [HFH_CHANNELS-1:0] chan_stale;
  output reg stale_set;

  // PACKET SEEN PER CHANNEL
  reg [HFH_CHANNELS-1:0] seen;
  integer line;

  always @* begin
    seen = {HFH_CHANNELS{1'b0}};
    for (line = 0; line < HFH_LINES; line = line + 1) begin
      if (hdr_valid[line]) begin
        seen[hdr_channel[line*HFH_CH_W+:HFH_CH_W]] = 1'b1;
      end
    end
  end

  // CYCLE COUNTER AND STAMPS
  // A channel is watched from its first packet after reset, so unused channels
  // never report stale. A STALE_TIMEOUT write restamps every channel, so each window
  // runs from the later of the channel's last header and the write.
  reg [STAMP_W-1:0] now_q;
  reg [HFH_CHANNELS*STAMP_W-1:0] stamp_q;
  reg [HFH_CHANNELS-1:0] armed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= {STAMP_W{1'b0}};
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  genvar gi;
  generate
    for (gi = 0; gi < HFH_CHANNELS; gi = gi + 1) begin : g_stamp
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stamp_q[gi*STAMP_W+:STAMP_W] <= {STAMP_W{1'b0}};
          armed_q[gi]                  <= 1'b0;
        end else begin
          if (seen[gi] || timeout_write) begin
            stamp_q[gi*STAMP_W+:STAMP_W] <= now_q;
          end
          if (seen[gi]) begin
            armed_q[gi] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // SCAN PIPELINE
  // One channel per cycle: read its stamp, form the age, compare. A packet of the
  // scanned channel or a timeout write while it is in the pipeline kills the
  // compare, because the stamp it carries is then out of date.
  reg  [    HFH_CH_W-1:0] scan_channel_q;
  reg                     read_valid_s1;
  reg  [    HFH_CH_W-1:0] read_channel_s1;
  reg  [     STAMP_W-1:0] read_stamp_s1;
  reg                     age_valid_s2;
  reg  [    HFH_CH_W-1:0] age_channel_s2;
  reg  [     STAMP_W-1:0] age_s2;
  reg  [HFH_CHANNELS-1:0] stale_q;
  wire                    expired_s2;

  assign expired_s2 = age_valid_s2 && !seen[age_channel_s2] && !timeout_write &&
      (age_s2 >= stale_timeout);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_channel_q  <= {HFH_CH_W{1'b0}};
      read_valid_s1   <= 1'b0;
      read_channel_s1 <= {HFH_CH_W{1'b0}};
      read_stamp_s1   <= {STAMP_W{1'b0}};
      age_valid_s2    <= 1'b0;
      age_channel_s2  <= {HFH_CH_W{1'b0}};
      age_s2          <= {STAMP_W{1'b0}};
    end else begin
      scan_channel_q <= scan_channel_q + 1'b1;

      read_valid_s1 <= armed_q[scan_channel_q] && !stale_q[scan_channel_q] &&
          !seen[scan_channel_q] && !timeout_write;
      read_channel_s1 <= scan_channel_q;
      read_stamp_s1 <= stamp_q[scan_channel_q*STAMP_W+:STAMP_W];

      age_valid_s2 <= read_valid_s1 && !seen[read_channel_s1] && !timeout_write;
      age_channel_s2 <= read_channel_s1;
      age_s2 <= now_q - read_stamp_s1;
    end
  end

  // STALE BITS
  // A timeout of 0 disables detection and clears every bit, and any timeout write
  // clears them because every window restarts. A packet wins over an expiry of its
  // channel in the same cycle.
  generate
    for (gi = 0; gi < HFH_CHANNELS; gi = gi + 1) begin : g_stale
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stale_q[gi] <= 1'b0;
        end else if (seen[gi] || timeout_write || (stale_timeout == {STAMP_W{1'b0}})) begin
          stale_q[gi] <= 1'b0;
        end else if (expired_s2 && (age_channel_s2 == gi)) begin
          stale_q[gi] <= 1'b1;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_set <= 1'b0;
    end else begin
      stale_set <= expired_s2 && (stale_timeout != {STAMP_W{1'b0}});
    end
  end

  // The bits are masked as well, so a read right after a write of 0 already sees 0.
  assign chan_stale = stale_q & {HFH_CHANNELS{stale_timeout != {STAMP_W{1'b0}}}};

endmodule
