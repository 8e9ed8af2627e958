// =============================================================================
// mtn_linv_bind.sv
// L^-1 buffer checks bound into both units for simulation
// =============================================================================

// The checkers assert their flags as concurrent assertions, so every
// simulation that reads this file checks the buffer ownership proved at
// MaxN = 16 at the block's own size. The flag outputs are left open.

/* verilator lint_off PINCONNECTEMPTY */

bind mtn_covariance mtn_linv_owner_check u_linv_owner_check (
  .clk_i                  (clk_i),
  .rst_ni                 (rst_ni),
  .job_clear_i            (job_clear_i),
  .linv_valid_i           (linv_valid_o),
  .linv_info_i            (linv_info_o),
  .linv_release_i         (linv_release_i),
  .linv_release_buf_i     (linv_release_buf_i),
  .write_i                ({u_linv.write_i && u_linv.write_buf_i == 1'b1,
                            u_linv.write_i && u_linv.write_buf_i == 1'b0}),
  .held_o                 (),
  .published_o            (),
  .write_free_o           (),
  .write_in_span_buffer_o (),
  .held_kept_o            (),
  .released_freed_o       (),
  .published_in_order_o   ()
);

bind mtn_whiten mtn_linv_user_check u_linv_user_check (
  .clk_i                (clk_i),
  .rst_ni               (rst_ni),
  .job_ctx_i            (job_ctx_i),
  .job_clear_i          (job_clear_i),
  .est_valid_i          (est_valid_i),
  .est_ready_i          (est_ready_o),
  .est_last_i           (est_i.last),
  .linv_valid_i         (linv_valid_i),
  .linv_info_i          (linv_info_i),
  .linv_release_i       (linv_release_o),
  .linv_release_buf_i   (linv_release_buf_o),
  .linv_read_en_i       (linv_read_en_o),
  .linv_read_buf_i      (linv_read_buf_o),
  .span_o               (),
  .arrived_o            (),
  .span_first_o         (),
  .reads_o              (),
  .groups_read_o        (),
  .read_in_span_o       (),
  .release_in_order_o   (),
  .release_after_last_o ()
);

/* verilator lint_on PINCONNECTEMPTY */
