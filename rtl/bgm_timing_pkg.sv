// Arithmetic shared by the timing error and timing lock detectors.
package bgm_timing_pkg;

  localparam int SQUARE_W = 19;  // widest operand; narrower callers sign-extend

  typedef logic signed [SQUARE_W-1:0] square_in_t;
  typedef logic [2*SQUARE_W-1:0] square_out_t;

  // A negative value is squared as its complement c = -value - 1, so (c + 1)^2 = c^2 + 2c + 1
  // and no carry chain is needed before the partial products. A sign-extended narrow operand
  // leaves the upper partial products constant zero, and synthesis removes them.
  function automatic square_out_t square(input square_in_t value);
    logic negative;
    logic [SQUARE_W-2:0] size;
    square_out_t sum;
    negative = value[SQUARE_W-1];
    size = negative ? ~value[SQUARE_W-2:0] : value[SQUARE_W-2:0];
    sum = negative ? (2 * SQUARE_W)'({size, 1'b1}) : '0;
    for (int k = 0; k < SQUARE_W - 1; k++) begin
      sum = sum + (((2 * SQUARE_W)'({size >> (k + 1), 2'b01}) & {(2 * SQUARE_W) {size[k]}}) << (2 * k));
    end
    return sum;
  endfunction

  localparam int ROTATE_W = 20;

  typedef logic signed [ROTATE_W-1:0] rotate_t;

  typedef struct packed {
    rotate_t re;
    rotate_t im;
  } rotated_t;

  // Turns r by exp(-j*pi*step/4). The odd steps take the diagonals sum_w = (re + im)/sqrt(2) and
  // dif_w = (re - im)/sqrt(2), which the caller forms once for every step.
  function automatic rotated_t rotate_octant(input logic [2:0] step, input rotate_t re_w,
                                             input rotate_t im_w, input rotate_t sum_w,
                                             input rotate_t dif_w);
    rotate_t a_re;
    rotate_t a_im;
    unique case (step)
      3'd0: begin
        a_re = re_w;
        a_im = im_w;
      end
      3'd1: begin
        a_re = sum_w;
        a_im = -dif_w;
      end
      3'd2: begin
        a_re = im_w;
        a_im = -re_w;
      end
      3'd3: begin
        a_re = -dif_w;
        a_im = -sum_w;
      end
      3'd4: begin
        a_re = -re_w;
        a_im = -im_w;
      end
      3'd5: begin
        a_re = -sum_w;
        a_im = dif_w;
      end
      3'd6: begin
        a_re = -im_w;
        a_im = re_w;
      end
      default: begin
        a_re = dif_w;
        a_im = sum_w;
      end
    endcase
    return '{re: a_re, im: a_im};
  endfunction

endpackage
