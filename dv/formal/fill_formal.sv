module fill_formal
  import sbk_pkg::*;
(
    input logic      started,
    input sbk_dres_t dres,
    input logic      mshr_alloc
);

  // A fill pass already holds its MSHR. It takes none and waits in no MSHR or quota order, which
  // fair.alloc assumes when it leaves the fill source out of the sources ahead of a waiter.
  always_comb begin
    if (started && mshr_alloc) assert (dres.src != SRC_FILL);
    if (started && dres.valid && dres.src == SRC_FILL) begin
      assert (dres.accept || dres.reason == RSN_EB_FULL);
    end
  end

endmodule

bind pipe_formal fill_formal u_fill (
    .started   (started),
    .dres      (dres),
    .mshr_alloc(mshr_alloc)
);
