// Stall phases and datatype draws shared by the FP8 unit testbenches

// phases: 0 streaming, 1 gaps and stalls, 2 mostly stalled, 3 rare gaps
function automatic int unsigned gap_percent(int unsigned phase);
  case (phase)
    0: return 0;
    1: return 30;
    2: return 10;
    default: return 5;
  endcase
endfunction

function automatic int unsigned stall_percent(int unsigned phase);
  case (phase)
    0: return 0;
    1: return 30;
    2: return 75;
    default: return 10;
  endcase
endfunction

function automatic dtype_e random_dtype(int unsigned fp8_percent);
  dtype_e others[3] = '{DT_FP32, DT_FP16, DT_BF16};
  if ($urandom_range(0, 99) < fp8_percent) begin
    return $urandom_range(0, 1) ? DT_FP8_E5M2 : DT_FP8_E4M3;
  end
  return others[$urandom_range(0, 2)];
endfunction
