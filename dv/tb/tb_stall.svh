// Random idle cycles of one stream end
class tb_stall;
  int unsigned percent;
  int unsigned longest;
  bit paused;
  protected int unsigned remaining;
  protected tb_random random;

  function new(tb_random random);
    this.random = random;
    percent = 0;
    longest = 1;
  endfunction

  function void set(int unsigned percent, int unsigned longest);
    this.percent = percent;
    this.longest = longest == 0 ? 1 : longest;
    remaining = 0;
  endfunction

  // Called once a cycle; 1 means the stream end stays idle in the next cycle
  function bit idle();
    if (paused) return 1'b1;
    if (remaining > 0) begin
      remaining--;
      return 1'b1;
    end
    if (percent != 0 && random.below(100) < percent) begin
      remaining = random.below(longest);
      return 1'b1;
    end
    return 1'b0;
  endfunction
endclass
