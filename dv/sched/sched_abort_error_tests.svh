    // An abort that comes while the rewriter completes a STREAM after its own
    // error must not replace that error, because the result is the first
    // error of the run.
    begin
      sched_image error_image;
      logic [31:0] error_addr;
      error_image = good_image(1, 4'h1, 8, 24);
      error_addr = place(error_image);
      flash.set_flip(error_addr + 4 * 7, 32'h0001_0000);
      abort_run(1, stream_program(error_image, error_addr), 60, 0, 0, ResultError, ErrFlashData,
                "abort after a flash error in a stream");
      error_image = good_image(3, 4'h1, 8, 24);
      error_addr = place(error_image);
      flash.set_resp(error_addr + 4 * 9, AxiRespSlvErr);
      abort_run(3, stream_program(error_image, error_addr), 80, 0, 0, ResultError, ErrAxiSlvErr,
                "abort after an AXI error in a stream");
      passing_run(0);
    end
