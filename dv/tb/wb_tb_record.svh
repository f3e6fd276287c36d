// =============================================================================
// wb_tb_record.svh : one dump record, expected or read
// =============================================================================
class wb_tb_record;
  int            channel;
  bit            data;
  bit     [15:0] seq;
  bit     [31:0] blk;
  bit     [ 2:0] offset;
  bit     [23:0] values   [$];
  longint        cycle;

  // an expected record that the specification allows to be missing, and
  // whether the script found it written (1), not written (0) or not yet (-1)
  bit            optional;
  int            kept          = -1;

  function automatic string key();
    return $sformatf("%s%0d", data ? "D" : "T", channel);
  endfunction

  function automatic string image();
    string text;
    if (data) text = $sformatf("D %0d %04h %08h %0h", channel, seq, blk, offset);
    else text = $sformatf("T %0d %04h %08h %0h %0d", channel, seq, blk, offset, values.size() / 2);
    foreach (values[i]) text = {text, $sformatf(" %06h", values[i])};
    return text;
  endfunction

  function automatic bit same(wb_tb_record other);
    if (channel != other.channel || data != other.data || seq != other.seq) return 0;
    if (blk != other.blk || offset != other.offset) return 0;
    if (values.size() != other.values.size()) return 0;
    foreach (values[i]) if (values[i] != other.values[i]) return 0;
    return 1;
  endfunction

  // the same dump seen on another channel
  function automatic bit same_dump(wb_tb_record other);
    wb_tb_record copy = new();
    copy.channel = channel;
    copy.data    = other.data;
    copy.seq     = other.seq;
    copy.blk     = other.blk;
    copy.offset  = other.offset;
    copy.values  = other.values;
    return same(copy);
  endfunction
endclass
