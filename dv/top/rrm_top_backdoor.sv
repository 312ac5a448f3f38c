// Harness access to the history cache's simulation arrays, bound into rrm_top.
module rrm_top_backdoor;

  export "DPI-C" function rrm_top_flip_cache_tag;
  export "DPI-C" function rrm_top_flip_cache_update_tag;

  // LOOKUP TAG COPY
  // Inverts one stored bit of a set's line in copy A, as a soft error would.
  // Copy A keeps even and odd sets in halves of their own, at row set_index >> 1.
  function automatic void rrm_top_flip_cache_tag(input int set_index, input int bit_index);
    int row;
    row = set_index >> 1;
    if (set_index[0]) begin
      rrm_top.u_hcache.u_tag_a_odd.u_flops.mem_reg[row][bit_index] =
          ~rrm_top.u_hcache.u_tag_a_odd.u_flops.mem_reg[row][bit_index];
    end else begin
      rrm_top.u_hcache.u_tag_a_even.u_flops.mem_reg[row][bit_index] =
          ~rrm_top.u_hcache.u_tag_a_even.u_flops.mem_reg[row][bit_index];
    end
  endfunction

  // UPDATE TAG COPY
  // The same in copy B, which only the update pipeline reads.
  function automatic void rrm_top_flip_cache_update_tag(input int set_index, input int bit_index);
    rrm_top.u_hcache.u_tag_b.u_flops.mem_reg[set_index][bit_index] =
        ~rrm_top.u_hcache.u_tag_b.u_flops.mem_reg[set_index][bit_index];
  endfunction

endmodule

bind rrm_top rrm_top_backdoor u_rrm_top_backdoor ();
