// =============================================================================
// tb_layout_pkg.sv : probed descriptor field positions for the testbench
// =============================================================================
package tb_layout_pkg;

  import tk_pkg::*;

  localparam int unsigned LocateW = $bits(locate_job_t);

  typedef logic [LocateW-1:0] locate_bits_t;

  // ---------------------------------------------------------------------------
  // Field search
  // ---------------------------------------------------------------------------
  // Each function sets one field of a cleared job to ones and returns the
  // lowest or highest set bit, so the positions follow the package even when
  // its fields are reordered or resized.
  typedef enum int unsigned {
    FieldDecode,
    FieldAmbiguous,
    FieldCapacity,
    FieldLen,
    FieldLambda0,
    FieldLambda1,
    FieldSeq,
    FieldErased0,
    FieldErased1,
    FieldPass,
    FieldErase
  } field_e;

  function automatic locate_bits_t field_mask(field_e field);
    locate_job_t job;
    job = '0;
    case (field)
      FieldDecode:    job.decode = '1;
      FieldAmbiguous: job.ambiguous = '1;
      FieldCapacity:  job.capacity = '1;
      FieldLen:       job.len = '1;
      FieldLambda0:   job.lambda[0] = '1;
      FieldLambda1:   job.lambda[1] = '1;
      FieldSeq:       job.sd.desc.seq = '1;
      FieldErased0:   job.sd.erased[0] = '1;
      FieldErased1:   job.sd.erased[1] = '1;
      FieldPass:      job.pass = '1;
      FieldErase:     job.erase = '1;
      default:        job = '0;
    endcase
    return locate_bits_t'(job);
  endfunction

  function automatic int unsigned field_lsb(field_e field);
    locate_bits_t mask;
    mask = field_mask(field);
    for (int unsigned i = 0; i < LocateW; i++) begin
      if (mask[i]) return i;
    end
    return LocateW;
  endfunction

  function automatic int unsigned field_width(field_e field);
    locate_bits_t mask;
    int unsigned  count;
    mask  = field_mask(field);
    count = 0;
    for (int unsigned i = 0; i < LocateW; i++) begin
      if (mask[i]) count++;
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // locate_job_t positions read by the harness
  // ---------------------------------------------------------------------------
  localparam int unsigned LocateDecodeLsb      = field_lsb(FieldDecode);
  localparam int unsigned LocateDecodeW        = field_width(FieldDecode);
  localparam int unsigned LocateAmbiguousLsb   = field_lsb(FieldAmbiguous);
  localparam int unsigned LocateAmbiguousW     = field_width(FieldAmbiguous);
  localparam int unsigned LocateCapacityLsb    = field_lsb(FieldCapacity);
  localparam int unsigned LocateCapacityW      = field_width(FieldCapacity);
  localparam int unsigned LocateLenLsb         = field_lsb(FieldLen);
  localparam int unsigned LocateLenW           = field_width(FieldLen);
  localparam int unsigned LocateLambdaLsb      = field_lsb(FieldLambda0);
  localparam int unsigned LocateLambdaStride   = field_lsb(FieldLambda1) - field_lsb(FieldLambda0);
  localparam int unsigned LocateLambdaSymW     = field_width(FieldLambda0);
  localparam int unsigned LocateLambdaTaps     = $bits(poly_t) / $bits(sym_t);
  localparam int unsigned LocateSeqLsb         = field_lsb(FieldSeq);
  localparam int unsigned LocateSeqW           = field_width(FieldSeq);
  localparam int unsigned LocateErasedLsb      = field_lsb(FieldErased0);
  localparam int unsigned LocateErasedStride   = field_lsb(FieldErased1) - field_lsb(FieldErased0);
  localparam int unsigned LocateErasedW        = field_width(FieldErased0);
  localparam int unsigned LocateErasedRows     = MAX_ROWS;
  localparam int unsigned LocatePassLsb        = field_lsb(FieldPass);
  localparam int unsigned LocatePassW          = field_width(FieldPass);
  localparam int unsigned LocateEraseLsb       = field_lsb(FieldErase);
  localparam int unsigned LocateEraseW         = field_width(FieldErase);

endpackage
