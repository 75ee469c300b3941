// Held commit checkers

module ipk_commit_front_sva #(
    parameter integer NUM_CH = 64
) (
    input wire              clk,
    input wire              rst_n,
    input wire [NUM_CH-1:0] pending_vec,
    input wire              post_valid,
    input wire [       5:0] post_ch,
    input wire              tag_valid,
    input wire [      15:0] tag_symnum,
    input wire [      15:0] post_symnum,
    input wire              bank_read,
    input wire              bank_written
);

  localparam integer IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  // One post per commit: the frame sync never posts over a pending apply point
  a_post_free :
  assert property (@(posedge clk) disable iff (!rst_n) post_valid |-> !pending_vec[post_ch[IDX_W-1:0]])
  else $error("timing front: apply point of channel %0d posted twice", post_ch);

  // The margin holds: the tag lands on the posted on-time output, never past it
  a_tag_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) tag_valid |-> tag_symnum == post_symnum)
  else $error("timing front: apply tag at symbol %0d, posted for %0d", tag_symnum, post_symnum);

  // The bank flips exactly on a tagged slot
  a_bank_flip :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_read != bank_written) == tag_valid);

endmodule

bind ipk_timing_front ipk_commit_front_sva #(
    .NUM_CH(NUM_CH)
) u_commit_front_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .pending_vec (apply_pending_reg),
    .post_valid  (apost_valid),
    .post_ch     (apost_ch),
    .tag_valid   (f1_current && apply_due),
    .tag_symnum  (ctx_nnext),
    .post_symnum (apply_symnum),
    .bank_read   (f1_current && ctx_bank),
    .bank_written(f1_current && bank_after)
);
