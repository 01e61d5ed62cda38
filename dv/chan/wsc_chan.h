/* =============================================================================
 * wsc_chan.h: channel emulator with upstream and downstream models
 * ============================================================================= */

#ifndef WSC_CHAN_H
#define WSC_CHAN_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Sizes and conventions
 * =============================================================================
 *
 * Arrays exchanged with the test bench have fixed sizes for the largest build.
 * Samples are indexed pol * WSC_CHAN_SAMPLE_STRIDE + sample, symbols
 * pol * WSC_CHAN_SYMBOL_STRIDE + symbol and LLRs
 * (pol * WSC_CHAN_SYMBOL_STRIDE + symbol) * WSC_CHAN_LANES + lane. Entries past
 * 2S samples or S symbols of a polarization are zero on output and ignored on
 * input.
 *
 * A label is a 6-bit value in the lane order of the output port: bit j is
 * lane j, unused lanes are zero. Formats are 0 QPSK, 1 16-QAM, 2 64-QAM.
 */

#define WSC_CHAN_MAX_SYMBOLS   16
#define WSC_CHAN_SAMPLE_STRIDE 32
#define WSC_CHAN_SYMBOL_STRIDE 16
#define WSC_CHAN_LANES         6
#define WSC_CHAN_SAMPLE_WORDS  64
#define WSC_CHAN_HARD_WORDS    32
#define WSC_CHAN_LLR_WORDS     192

#define WSC_FMT_QPSK  0
#define WSC_FMT_QAM16 1
#define WSC_FMT_QAM64 2

/* Frame and pilot layout, per polarization */
#define WSC_FRAME_SYMBOLS     2048
#define WSC_PILOT_SPACING     32
#define WSC_PILOT_OFFSET      0
#define WSC_FRAME_PILOTS      64
#define WSC_SYNC_PILOTS       8
#define WSC_NUMBER_PILOTS     8

#define WSC_SYMBOL_RATE_HZ    9.6e9

typedef struct wsc_chan wsc_chan_t;

/* =============================================================================
 * Life cycle
 * =============================================================================
 *
 * symbols is S, 16 or 4. Every random stream (data, noise, phase noise,
 * channel matrix, gaps) derives from seed, each from its own generator, so a
 * change of the gap pattern or of the noise leaves the transmitted symbols
 * unchanged. NULL on a bad argument.
 */
wsc_chan_t *wsc_chan_new(int symbols, int seed);
void        wsc_chan_free(wsc_chan_t *ch);

/* =============================================================================
 * Configuration
 * =============================================================================
 *
 * An unknown key or an illegal value prints a message to stderr and ends the
 * process with exit status 1, so a test bench with a typo cannot pass. Keys
 * marked "start" are legal only before the first call of wsc_chan_block; the
 * others may change at any time and apply from the next generated sample.
 *
 *   key              default  meaning
 *   ---------------  -------  ------------------------------------------------
 *   format           1        start: format from the first frame
 *   switch_frame     -1       start: frame number from which switch_format is
 *                             sent, -1 for none
 *   switch_format    0        start: format sent from switch_frame on
 *   switch_every     1        start: frames from one switch to the next
 *   switch_format_2  -1       start: format sent from switch_frame +
 *                             switch_every on, -1 for no further switch
 *   switch_format_3  -1       start: the same, two steps after switch_frame
 *   switch_format_4  -1       start: the same, three steps after switch_frame
 *   switch_format_5  -1       start: the same, four steps after switch_frame
 *   switch_format_6  -1       start: the same, five steps after switch_frame
 *   switch_repeat    0        start: 1 starts the list of switch formats again
 *                             after its last entry, at the same spacing
 *   first_frame      0        start: frame number of the first frame, 0..65535
 *   pilots           1        start: 1 inserts pilots, 0 sends data only
 *   snr_db           99       Es/N0 per polarization in dB, 99 or more: no noise
 *   jones            0        0 identity, 1 random unitary from the seed with
 *                             pdl_db, 2 the example matrix (33) of section IV.A
 *                             of "Electronic Polarization Control Algorithms
 *                             for Coherent Optical Transmission", 3 PDL alone
 *                             along the axis pdl_axis_deg, 4 a rotation by
 *                             pdl_axis_deg with no loss, 5 the fixed matrix
 *                             of the keys jones_00_re to jones_11_im; every
 *                             matrix is scaled to unit mean power gain
 *   jones_00_re,     I        entries of the fixed matrix of jones 5 by row
 *   jones_00_im, ..           and column, real and imaginary part, -4 to 4;
 *   jones_11_im               the identity by default
 *   pdl_db           0        polarization-dependent loss of jones 1 and 3, dB
 *   pdl_axis_deg     0        lossy axis of jones 3 from Y towards -X (its
 *                             lossless axis from X towards Y), or the
 *                             rotation of jones 4, degrees
 *   dgd              0        differential group delay in symbols, fractional,
 *                             between the transmitted polarizations
 *   linewidth        0        sum linewidth times symbol duration, delta_f*T
 *   freq_offset_hz   0        carrier frequency offset, |value| <= 200e6
 *   rotation_rad_s   0        endless polarization rotation rate on the
 *                             Poincare sphere, rad/s, about an axis from seed
 *   rolloff          0.1      raised-cosine roll-off, 0.01 to 1
 *   span             16       pulse truncation, symbols each side, 4 to 64
 *   rms              32       target rms amplitude per polarization sample,
 *                             with the pilot power of the first format and
 *                             the noise included
 *   gain_db          0        extra power gain after the rms scaling, dB
 *   mute             0        1 sends valid blocks of zero samples while the
 *                             transmitter runs on
 *   gap_mode         0        0 none, 1 single idle clock after every
 *                             gap_period valid blocks, 2 gap_length idle clocks
 *                             after every gap_period valid blocks, 3 valid and
 *                             idle clocks alternate, 4 each clock idle with
 *                             probability gap_prob
 *   gap_period       8        valid blocks between gaps, modes 1 and 2
 *   gap_length       20       idle clocks of a long gap, mode 2
 *   gap_prob         0.1      idle probability, mode 4, 0 to 0.99
 *   align_after      16384    symbols per polarization observed before the
 *                             downstream alignment is first tried
 *   align_window     1024     symbols per alignment trial and per quadrant
 *                             check
 *   align_max_ser    0.3      largest symbol error rate that is accepted as
 *                             alignment, and above which a window counts a slip
 *   delay_min        -4       smallest symbol delay searched, -256 to 256
 *   delay_max        12       largest symbol delay searched, -256 to 256
 *   count_after      0        symbols per polarization observed before BER
 *                             counting may start (it also waits for alignment)
 *   count_pilots     0        1 counts pilot symbols in BER and LLR figures
 *   track_quadrant   1        1 searches the quadrant again after a window
 *                             above align_max_ser (a slip), 0 keeps it fixed
 *
 * The key realign is a command rather than a setting: it drops the downstream
 * alignment, and the search starts again after the given number of further
 * symbols per polarization (align_after moves there). The BER and LLR figures
 * run on, and symbols observed while unaligned are not counted.
 */
void wsc_chan_config(wsc_chan_t *ch, const char *key, double value);

/* =============================================================================
 * Upstream
 * =============================================================================
 *
 * One clock of the rate adapter. valid follows gap_mode. In a valid clock the
 * arrays hold the next 2S samples per polarization, 8-bit two's-complement
 * values in -128..127, even samples at symbol instants; in an idle clock they
 * are zero and no symbol is consumed.
 */
void wsc_chan_block(wsc_chan_t *ch, int *valid, int *in_re, int *in_im);

/* =============================================================================
 * Downstream
 * =============================================================================
 *
 * One clock of the slice output. Calls with out_valid low are ignored. The
 * n-th valid call is matched to the n-th valid block of wsc_chan_block. hard
 * holds a 6-bit label per symbol (out_hard_o), llr the 5-bit signed LLRs
 * (out_llr_o) and the format of each symbol (out_format_o), 16 entries of
 * which S are used.
 *
 * Alignment: after align_after symbols, each window of align_window symbols
 * is tried against every source polarization, symbol delay in
 * [delay_min, delay_max] and quadrant rotation k*pi/2, separately for each
 * output polarization. The first window whose best candidates map the two
 * outputs to different sources with a symbol error rate at most align_max_ser
 * fixes source and delay. Symbols whose transmitted format differs from their
 * own observed format are counted as format mismatches and left out.
 */
void wsc_chan_observe(wsc_chan_t *ch, int out_valid, const int *hard, const int *llr,
                      const int *format);

/* Bit error rate since alignment (or the last restart); 1.0 when not aligned
 * or when no bit has been counted. */
double wsc_chan_ber(wsc_chan_t *ch);

/* Clears the BER and LLR figures; alignment is kept. */
void wsc_chan_restart_count(wsc_chan_t *ch);

/* =============================================================================
 * Statistics
 * =============================================================================
 *
 * An unknown key ends the process like wsc_chan_config.
 *
 *   key                 meaning
 *   ------------------  ----------------------------------------------------
 *   aligned             1 once source and delay are fixed
 *   swap                1 when output X carries transmitted Y
 *   delay_x, delay_y    symbol delay of output X and Y
 *   quad_x, quad_y      current quadrant rotation of output X and Y, 0..3
 *   slips               quadrant changes found after alignment
 *   bits, bit_errors    counted bits and bit errors
 *   bits_x, bits_y      counted bits of output X and of output Y
 *   bit_errors_x,       counted bit errors of output X and of output Y
 *   bit_errors_y
 *   symbols             counted symbols, both polarizations
 *   symbol_errors       counted symbols with any bit error
 *   llr_correct         mean |LLR| of counted bits with a correct hard bit
 *   llr_wrong           mean |LLR| of counted bits with a wrong hard bit
 *   mi                  mutual information in bit per bit between the
 *                       transmitted bit and the 5-bit LLR, from the histogram
 *   format_mismatch     symbols left out because of a format mismatch
 *   bad_format          observed blocks with a symbol format outside 0..2
 *   hard_llr_conflicts  bits with hard 1 and LLR > 0 or hard 0 and LLR < 0,
 *                       every observed block
 *   unused_lane_errors  nonzero hard bit or LLR in an unused lane, every
 *                       observed block
 *   blocks_in           valid blocks sent
 *   blocks_out          valid blocks observed
 *   clocks_in           calls of wsc_chan_block
 *   block_format        transmitted format of the first symbol of the last
 *                       block sent
 *   block_frame_start   1 when the last block sent holds a frame's first symbol
 *   frame_number        frame number of the first symbol of the last block sent
 *   samples             sample components sent (I and Q count separately)
 *   saturated           sample components clipped to -128 or 127
 *   scale               current amplitude scale from unit power to samples
 *   config_changes      calls of wsc_chan_config
 */
double wsc_chan_stat(wsc_chan_t *ch, const char *key);

/* =============================================================================
 * Transmitted symbols
 * =============================================================================
 *
 * Symbol index counts symbols of one polarization from the first sent. The
 * last 65536 symbols stay available; outside them the calls return -1.
 */
int wsc_chan_tx_label(wsc_chan_t *ch, int pol, int index);
int wsc_chan_tx_format(wsc_chan_t *ch, int index);
int wsc_chan_tx_pilot(wsc_chan_t *ch, int index);

/* =============================================================================
 * Test access (C only)
 * =============================================================================
 */

/* Fixes the downstream alignment instead of searching it. */
void wsc_chan_force_align(wsc_chan_t *ch, int swap, int delay_x, int delay_y, int quad_x,
                          int quad_y);

/* Transmitted point of symbol index of polarization pol, unit mean power;
 * zero outside the last 65536 symbols. */
void wsc_chan_tx_point(wsc_chan_t *ch, int pol, int index, double *re, double *im);

/* Sample of the last block before scaling and quantization, unit symbol power,
 * index pol * WSC_CHAN_SAMPLE_STRIDE + sample. */
void wsc_chan_last_analog(wsc_chan_t *ch, double *re, double *im);

/* =============================================================================
 * Constellations and pilots
 * =============================================================================
 *
 * Quadrant q of a point is 0 for (+,+), 1 (-,+), 2 (-,-), 3 (+,-), so q + 1
 * is a rotation by pi/2. A pilot is the corner point of the active format in
 * its quadrant. Pilot k of a frame sits at symbol k * 32 + WSC_PILOT_OFFSET.
 * Pilots 0 to 7 carry the sync word, a fixed quadrant sequence per
 * polarization. Pilots 8 to 15 carry the frame number differentially: pilot
 * 8 + i of X carries bit 2i and of Y bit 2i + 1, a one adding 2 (a rotation
 * by pi) to the quadrant of the pilot before. Pilots 16 to 63 follow the
 * fixed sequence of their polarization.
 */
int    wsc_bits_per_symbol(int format);
int    wsc_label_mask(int format);
void   wsc_map_label(int format, int label, double *re, double *im);
int    wsc_demap_hard(int format, double re, double im);
int    wsc_rotate_label(int format, int label, int quarter_turns);
int    wsc_pilot_quadrant(int pol, int pilot, unsigned frame_number);
int    wsc_corner_label(int format, int quadrant);
int    wsc_point_quadrant(double re, double im);

/* Decodes the quadrants of pilots 0 to 15 of both polarizations, each rotated
 * by an unknown quadrant. Returns 0 and the frame number and rotations when
 * both sync words match, -1 otherwise. */
int wsc_frame_decode(const int *quad_x, const int *quad_y, unsigned *frame_number,
                     int *rotation_x, int *rotation_y);

/* =============================================================================
 * SystemVerilog imports
 * =============================================================================
 *
 *   import "DPI-C" function chandle wsc_chan_new(input int symbols, input int seed);
 *   import "DPI-C" function void    wsc_chan_free(input chandle ch);
 *   import "DPI-C" function void    wsc_chan_config(input chandle ch, input string key,
 *                                                   input real value);
 *   import "DPI-C" function void    wsc_chan_block(input chandle ch, output int valid,
 *                                                  output int in_re[64], output int in_im[64]);
 *   import "DPI-C" function void    wsc_chan_observe(input chandle ch, input int out_valid,
 *                                                    input int hard[32], input int llr[192],
 *                                                    input int format[16]);
 *   import "DPI-C" function real    wsc_chan_ber(input chandle ch);
 *   import "DPI-C" function void    wsc_chan_restart_count(input chandle ch);
 *   import "DPI-C" function real    wsc_chan_stat(input chandle ch, input string key);
 *   import "DPI-C" function int     wsc_chan_tx_label(input chandle ch, input int pol,
 *                                                     input int index);
 *   import "DPI-C" function int     wsc_chan_tx_format(input chandle ch, input int index);
 *   import "DPI-C" function int     wsc_chan_tx_pilot(input chandle ch, input int index);
 *
 * The array arguments reach C through the wrappers in wsc_chan_dpi.c, which
 * take the fixed-size arrays as const int * and int *.
 */

#ifdef __cplusplus
}
#endif

#endif
