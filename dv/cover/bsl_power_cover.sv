// Power state cover points

module bsl_power_cover
  import bsl_pkg::*;
(
  input logic       i_clk,
  input logic       i_rst_n,
  input logic       i_cke_req,
  input logic       i_audio_wake,
  input maint_req_t o_req,
  input logic       i_ack
);

  localparam int PD_ENTER = 0;
  localparam int PD_EXIT = 1;
  localparam int SR_ENTER = 2;
  localparam int SR_EXIT = 3;
  localparam int PD_EXIT_AUDIO = 4;
  localparam int SR_EXIT_AUDIO = 5;

  // State changes, and exits after an audio wake
  covergroup cg_power_state with function sample (int change);
    cp_change: coverpoint change {
      bins pd_enter = {PD_ENTER};
      bins pd_exit = {PD_EXIT, PD_EXIT_AUDIO};
      bins sr_enter = {SR_ENTER};
      bins sr_exit = {SR_EXIT, SR_EXIT_AUDIO};
      bins pd_exit_audio = {PD_EXIT_AUDIO};
      bins sr_exit_audio = {SR_EXIT_AUDIO};
    }
  endgroup

  cg_power_state power_state = new();

  // Note an audio wake since the last entry. The power-up PDX that raises
  // CKE is left out, because no power-down preceded it.
  logic audio_seen_r;
  logic decided;
  logic audio;

  assign decided = o_req.valid && i_ack;
  assign audio = audio_seen_r || i_audio_wake;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      audio_seen_r <= 1'b0;
    end else begin
      if (i_audio_wake) audio_seen_r <= 1'b1;
      if (decided) begin
        case (o_req.cmd)
          CMD_PDE: power_state.sample(PD_ENTER);
          CMD_SRE: power_state.sample(SR_ENTER);
          CMD_PDX: if (!i_cke_req) power_state.sample(audio ? PD_EXIT_AUDIO : PD_EXIT);
          CMD_SRX: power_state.sample(audio ? SR_EXIT_AUDIO : SR_EXIT);
          default: ;
        endcase
        if (o_req.cmd inside {CMD_PDE, CMD_SRE}) audio_seen_r <= i_audio_wake;
      end
    end
  end

  corner_audio_at_sr_entry: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    decided && o_req.cmd == CMD_SRE && i_audio_wake);

endmodule

bind bsl_power bsl_power_cover u_power_cover (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_cke_req   (i_cke_req),
  .i_audio_wake(i_audio_wake),
  .o_req       (o_req),
  .i_ack       (i_ack)
);
