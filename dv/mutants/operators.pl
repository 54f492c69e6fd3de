#!/usr/bin/env perl
# Mutation operators for drawn lines
#
# Reads "unit<TAB>commit:path:line:text" and prints
# "unit<TAB>class<TAB>path<TAB>line<TAB>old<TAB>new" for every statement that
# one operator can change. The first operator in the list that matches the
# expression part of the line is applied once, at its first match.
use strict;
use warnings;

# Fixed operator list, tried in order
my @operators = (
    [qr/ == /,                        ' != '],
    [qr/ != /,                        ' == '],
    [qr/ && /,                        ' || '],
    [qr/ \|\| /,                      ' && '],
    [qr/ >= /,                        ' > '],
    [qr/ <= /,                        ' < '],
    [qr/ > /,                         ' >= '],
    [qr/ < /,                         ' <= '],
    [qr/ \+ (1'b1|1'd1|'d1|1)\b/,     sub { " - $1" }],
    [qr/ - (1'b1|1'd1|'d1|1)\b/,      sub { " + $1" }],
    [qr/!(?=[\w(])/,                  ''],
    [qr/~(?=[\w(])/,                  ''],
    [qr/1'b1/,                        "1'b0"],
    [qr/1'b0/,                        "1'b1"],
    [qr/ ~\^ /,                       ' ^ '],
    [qr/ \^ /,                        ' ~^ '],
    [qr/ \| /,                        ' & '],
    [qr/ & /,                         ' | '],
    [qr/ \+ /,                        ' - '],
    [qr/ - /,                         ' + '],
    [qr/ << /,                        ' >> '],
    [qr/ >> /,                        ' << '],
    # Off by one, but never a slice top, slice width or cast width, where a
    # wider value would only be truncated again
    [qr/(?<![\w'.])(?<!\+:)(?<!-:)(\d+'d)?(\d+)(?![\w'.:]|\)')/, sub { ($1 // '') . ($2 + 1) }],
);

my $control_name = qr/state|valid|ready|_en\b|enable|count|busy|done|start|last|flag|full|empty|stall
    |abort|err|req|ack|grant|pend|credit|ptr|head|tail|level|active|fire|take|wrap|_ok\b|ok\b|idle
    |push|pop|hold|kick|issue|run|sel|flush|drain|wait|retry|phase|step/x;

my $depth = 0;
while (my $input = <STDIN>) {
    chomp $input;
    my ($unit, $rest) = split /\t/, $input, 2;
    my (undef, $path, $number, $text) = split /:/, $rest, 4;

    # Skip block comments, functions and everything that is not a statement
    if ($text =~ m{/\*} && $text !~ m{\*/}) { $depth = 1; next; }
    if ($depth) { $depth = 0 if $text =~ m{\*/}; next; }
    next if $text =~ m{^\s*(//|$)};
    next if $text =~ /^\s*(logic|wire|reg|bit|int|localparam|parameter|input|output|inout|typedef|genvar|import|module|endmodule|function|endfunction|for|always|initial|case|unique|end(?!\s+else\s+if)|begin|default\s*:\s*begin)\b/;
    next if $text =~ /^\s*[.)#]/ || $text =~ /\$|@|assert|cover|assume/;
    $text =~ s{\s*//.*$}{};

    # Split the line into its fixed part and the expression to mutate
    my ($head, $body, $tail, $class);
    if ($text =~ /^(\s*(?:end\s+)?(?:else\s+)?if\s*)(\((?:[^()]++|(?2))*\))(.*)$/) {
        ($head, $body, $tail, $class) = ($1, $2, $3, 'control');
    } elsif ($text =~ /^(\s*(?:assign\s+)?([^=<>!?;]*?)\s(?:<=|=)\s)(.*;)\s*$/) {
        ($head, $body, $tail) = ($1, $3, '');
        my $target = $2;
        $class = ($target =~ $control_name || $body =~ /1'b|==|!=|&&|\|\||[<>]=?\s|!/) ? 'control' : 'datapath';
    } else {
        next;
    }

    # Apply the first operator that matches
    for my $operator (@operators) {
        my ($pattern, $replace) = @$operator;
        next unless $body =~ $pattern;
        my $new_body = $body;
        if (ref $replace) {
            $new_body =~ s/$pattern/$replace->()/e;
        } else {
            $new_body =~ s/$pattern/$replace/;
        }
        next if $new_body eq $body;
        my $old = $text;
        my $new = $head . $new_body . $tail;
        s/^\s+|\s+$//g for $old, $new;
        print join("\t", $unit, $class, $path, $number, $old, $new), "\n";
        last;
    }
}
