// aes_driver: plays the formatter's token arbiter at the AES unit's input.
// Sends the queued tokens in order, one per cycle at most, with idle cycles at gap_pm per
// mille; an offered token (valid and every payload bit) is held until in_ready_o takes it.
// When no token is offered the payload inputs carry noise, which the unit must ignore. A
// taken token goes to the scoreboard with its accepting cycle.
class aes_driver;

  aes_cfg cfg;
  aes_scoreboard sb;
  aes_tok q[$];
  int unsigned gap_pm;
  // Drive of the cycle.
  bit valid;
  aes_tok cur;
  // Statistics.
  int unsigned n_acc;
  longint acc_cycles[$];  // accepting cycle of every token, in order
  int unsigned n_not_ready;  // cycles with a token offered and not taken

  function new(aes_cfg cfg, aes_scoreboard sb);
    this.cfg    = cfg;
    this.sb     = sb;
    gap_pm      = 0;
    n_acc       = 0;
    n_not_ready = 0;
    reset();
  endfunction

  function void reset();
    valid = 1'b0;
    cur   = null;
  endfunction

  function void push(aes_tok t);
    q.push_back(t);
  endfunction

  function bit busy();
    return valid || (q.size() != 0);
  endfunction

  // Handshake of cycle c.
  function void sample (longint c, bit ready);
    if (!valid) return;
    if (ready) begin
      cur.acc_cycle = c;
      sb.expect_tok(cur);
      acc_cycles.push_back(c);
      n_acc++;
      valid = 1'b0;
      cur   = null;
    end else begin
      n_not_ready++;
    end
  endfunction

  // Token of cycle c (held while not taken).
  function void drive(longint c);
    if (valid || q.size() == 0) return;
    if (gap_pm != 0 && $urandom_range(999) < gap_pm) return;
    cur   = q.pop_front();
    valid = 1'b1;
  endfunction

endclass : aes_driver
