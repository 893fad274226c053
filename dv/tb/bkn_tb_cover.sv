// Test plan cover points

module bkn_tb_cover
  import bkn_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                bin_valid,
    input pass_t                               bin_pass,
    input logic           [         LANES-1:0] issue_valid,
    input issue_t         [         LANES-1:0] issue,
    input credit_count_t  [         LANES-1:0] credit_return,
    input logic           [               2:0] perf_hiz_rejects,
    input logic                                strip_binning,
    input status_events_t                      events,
    input logic                                abort_write,
    input abort_t                              abort_seq,
    input logic           [   PASS_COPIES-1:0] rnd_valid,
    input logic           [STORE_CHANNELS-1:0] store_wr_req_valid,
    input logic           [STORE_CHANNELS-1:0] store_wr_req_ready,
    input logic                                strip_flush,
    input logic                                m0_bvalid,
    input logic                                m0_bready,
    input logic           [               1:0] m0_bresp,
    input logic                                m0_rvalid,
    input logic                                m0_rready,
    input logic           [               1:0] m0_rresp,
    input logic                                m1_bvalid,
    input logic                                m1_bready,
    input logic           [               1:0] m1_bresp,
    input logic                                m1_rvalid,
    input logic                                m1_rready,
    input logic           [               1:0] m1_rresp
);

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Pass modes, sampled once per pass as binning starts
  covergroup pass_modes_cg with function sample (pass_t pass);
    tile_size: coverpoint pass.desc.tile_size {
      bins tile_16x16 = {TILE_16X16};
      bins tile_32x16 = {TILE_32X16};
      bins tile_32x32 = {TILE_32X32};
    }
    samples: coverpoint pass.desc.samples {
      bins samples_1 = {SAMPLES_1};
      bins samples_2 = {SAMPLES_2};
      bins samples_4 = {SAMPLES_4};
    }
    targets: coverpoint pass.desc.targets_m1 {
      bins one = {2'd0};
      bins two = {2'd1};
      bins three = {2'd2};
      bins four = {2'd3};
    }
    depth_format: coverpoint pass.desc.depth_format {
      bins none = {DEPTH_NONE};
      bins d24s8 = {DEPTH_D24S8};
      bins d32f_s8 = {DEPTH_D32F_S8};
    }
    depth_layout: coverpoint pass.desc.depth_layout {
      bins linear = {LAYOUT_LINEAR};
      bins blocked = {LAYOUT_BLOCKED};
    }
    tile_order: coverpoint pass.desc.tile_order {
      bins raster = {ORDER_RASTER};
      bins strip = {ORDER_STRIP};
      bins morton = {ORDER_MORTON};
    }
    binning: coverpoint pass.desc.strip_mode {
      bins frame = {1'b0};
      bins strip = {1'b1};
    }
    hiz: coverpoint pass.desc.hiz_off {
      bins on = {1'b0};
      bins off = {1'b1};
    }
  endgroup

  // Format and layout of every target in use
  covergroup target_modes_cg with function sample (target_desc_t target);
    format: coverpoint target.format {
      bins rgba8 = {FORMAT_RGBA8};
      bins rgb10a2 = {FORMAT_RGB10A2};
      bins rgba16f = {FORMAT_RGBA16F};
      bins r32f = {FORMAT_R32F};
    }
    layout: coverpoint target.layout {
      bins linear = {LAYOUT_LINEAR};
      bins blocked = {LAYOUT_BLOCKED};
    }
  endgroup

  pass_modes_cg   pass_modes = new();
  target_modes_cg target_modes = new();
  logic           bin_valid_r;

  // Sample the modes of each new pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin_valid_r <= 1'b0;
    end else begin
      bin_valid_r <= bin_valid;
      if (bin_valid && !bin_valid_r) begin
        pass_modes.sample(bin_pass);
        for (int target = 0; target < MAX_TARGETS; target++) begin
          if (target <= int'(bin_pass.desc.targets_m1)) begin
            target_modes.sample(bin_pass.desc.target[target]);
          end
        end
      end
    end
  end

  // Collect the issue classes over the lanes
  logic parked_issue;
  logic independent_issue;
  logic store_start;

  always_comb begin
    parked_issue = 1'b0;
    independent_issue = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      parked_issue |= issue_valid[lane] && issue[lane].parked;
      independent_issue |= issue_valid[lane] && issue[lane].independent;
    end
  end

  assign store_start = |(store_wr_req_valid & store_wr_req_ready);

  // Ordering
  c_parked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) parked_issue);
  c_independent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) independent_issue);
  c_early_give_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) credit_return != '0);

  // Hierarchical Z
  c_hiz_reject :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) perf_hiz_rejects != '0);

  // Incremental render and strips
  c_segment_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) events.segment_done && !strip_binning);
  c_segment_strip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) events.segment_done && strip_binning);
  c_strip_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) events.strip_done);
  c_store_under_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) store_start && strip_flush);

  // Abort in each phase of a pass
  c_abort_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_write && !bin_valid && rnd_valid == '0);
  c_abort_binning :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_write && bin_valid);
  c_abort_rendering :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_write && rnd_valid != '0);
  c_abort_storing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_write && store_wr_req_valid != '0);
  c_abort_cancel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_seq.cancel);
  c_abort_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_seq.clear);
  c_abort_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) events.abort_done);

  // Bus errors on each manager and channel
  c_m0_write_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) m0_bvalid && m0_bready && m0_bresp == RESP_SLVERR);
  c_m0_write_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) m0_bvalid && m0_bready && m0_bresp == RESP_DECERR);
  c_m0_read_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) m0_rvalid && m0_rready && m0_rresp == RESP_SLVERR);
  c_m0_read_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) m0_rvalid && m0_rready && m0_rresp == RESP_DECERR);
  c_m1_write_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) m1_bvalid && m1_bready && m1_bresp == RESP_SLVERR);
  c_m1_write_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) m1_bvalid && m1_bready && m1_bresp == RESP_DECERR);
  c_m1_read_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) m1_rvalid && m1_rready && m1_rresp == RESP_SLVERR);
  c_m1_read_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) m1_rvalid && m1_rready && m1_rresp == RESP_DECERR);
  c_bus_error_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) events.bus_error);

endmodule

// Wake of a parked quad, by a retire and by a registration race
module bkn_tb_cover_order_lane (
    input logic i_clk,
    input logic i_rst_n,
    input logic retire_wake,
    input logic race_wake
);

  c_wake_by_retire :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) retire_wake);
  c_wake_by_race :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) race_wake);

endmodule

// Early quad sent late behind a pending late quad
module bkn_tb_cover_zs_lane (
    input logic i_clk,
    input logic i_rst_n,
    input logic take,
    input logic triangle,
    input logic pending,
    input logic late_state
);

  c_demoted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take && triangle && pending && !late_state);

endmodule

bind bkn_top bkn_tb_cover u_tb_cover (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .bin_valid         (bin_valid),
    .bin_pass          (bin_pass),
    .issue_valid       (issue_valid),
    .issue             (issue),
    .credit_return     (credit_return),
    .perf_hiz_rejects  (perf_hiz_rejects),
    .strip_binning     (strip_binning),
    .events            (events),
    .abort_write       (abort),
    .abort_seq         (abort_seq),
    .rnd_valid         (rnd_valid),
    .store_wr_req_valid(store_wr_req_valid),
    .store_wr_req_ready(store_wr_req_ready),
    .strip_flush       (|u_list_writer.dom_flush),
    .m0_bvalid         (i_m0_axi_bvalid),
    .m0_bready         (o_m0_axi_bready),
    .m0_bresp          (i_m0_axi_bresp),
    .m0_rvalid         (i_m0_axi_rvalid),
    .m0_rready         (o_m0_axi_rready),
    .m0_rresp          (i_m0_axi_rresp),
    .m1_bvalid         (i_m1_axi_bvalid),
    .m1_bready         (o_m1_axi_bready),
    .m1_bresp          (i_m1_axi_bresp),
    .m1_rvalid         (i_m1_axi_rvalid),
    .m1_rready         (o_m1_axi_rready),
    .m1_rresp          (i_m1_axi_rresp)
);

bind bkn_quad_order_lane bkn_tb_cover_order_lane u_tb_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .retire_wake(s3_wake_r),
    .race_wake  (race_valid)
);

bind bkn_zs_lane bkn_tb_cover_zs_lane u_tb_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .take      (in_to_op),
    .triangle  (in_triangle),
    .pending   (in_pending),
    .late_state(in_quad_r.late || in_state.writes_depth || in_state.may_discard)
);
