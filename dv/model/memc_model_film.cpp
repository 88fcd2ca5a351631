#include "memc_model.h"

#include <stdexcept>
#include <string>

namespace memc {

namespace {

bool first_phase(unsigned cadence, unsigned phase) {
  return phase == 0 || (cadence == Cad32 && phase == 2);
}

}  // namespace

// ROLES
// Roles follow the decisions in picture order, each from the picture before it.
void Model::assign_roles() {
  while (roles_next_ < pictures_.size()) {
    const size_t pic = roles_next_;
    Picture& picture = pictures_[pic];
    if (!picture.complete || !picture.decided) break;
    const Decision& d = picture.decision;
    const Picture* before = !picture.no_predecessor && pic > 0 ? &pictures_[pic - 1] : nullptr;

    picture.film = false;
    if (d.cadence != CadVideo) {
      if (first_phase(d.cadence, d.phase))
        picture.film = true;
      else if (before && before->film && before->decision.cadence == d.cadence &&
               before->decision.phase + 1 == d.phase)
        picture.film = true;
    }
    picture.source = !picture.film || first_phase(d.cadence, d.phase);
    picture.frame = picture.source ? pic : before->frame;
    picture.source_before = -1;
    if (before)
      for (size_t n = pic; n-- > picture.run_start;)
        if (pictures_[n].source) {
          picture.source_before = static_cast<int>(n);
          break;
        }
    picture.role = true;
    ++roles_next_;
  }
}

// A film field with a follower is woven with it. The next picture's role settles it, or
// the end of the sequence.
bool Model::weave_of(size_t source, bool& weave) const {
  weave = false;
  const Picture& picture = pictures_[source];
  if (!picture.film || !picture.settings.interlaced) return true;
  const size_t next = source + 1;
  if (next == pictures_.size()) return gap_;
  if (pictures_[next].no_predecessor) return true;
  if (!pictures_[next].role) return false;
  weave = !pictures_[next].source;
  return true;
}

// The display time of a source picture is final once the next source picture of its
// sequence has its role, or the sequence ends before one
bool Model::half_of(size_t source, uint64_t& half) const {
  const Picture& picture = pictures_[source];
  if (!picture.film)
    half = 2 * uint64_t(source);
  else if (picture.decision.cadence == Cad32 && picture.decision.phase == 2)
    half = 2 * uint64_t(source) + 4;
  else
    half = 2 * uint64_t(source) + 3;
  for (size_t n = source + 1;; ++n) {
    if (2 * uint64_t(n) > half) return true;  // no later source can move it
    if (n == pictures_.size()) return gap_;
    if (pictures_[n].no_predecessor) return true;
    if (!pictures_[n].role) return false;
    if (!pictures_[n].source) continue;
    if (half >= 2 * uint64_t(n)) half = 2 * uint64_t(n) - 1;
    return true;
  }
}

bool Model::known_end_after(size_t pic) const {
  if (pic + 1 < pictures_.size()) return pictures_[pic + 1].no_predecessor;
  return pic + 1 == pictures_.size() && gap_;
}

size_t Model::frame_last(size_t source) const {
  const Picture& picture = pictures_[source];
  if (!picture.film) return source;
  if (picture.decision.cadence == Cad32 && picture.decision.phase == 2) return source + 2;
  return source + 1;
}

bool Model::role_known(unsigned pic) const {
  if (!settings_known(pic)) throw std::out_of_range("role_known: picture not started");
  return pictures_[pic].role;
}

namespace {

void need_role(bool known, unsigned pic) {
  if (!known) throw std::out_of_range("role of picture " + std::to_string(pic) + " not known");
}

}  // namespace

bool Model::film_in_passes(unsigned pic) const {
  need_role(role_known(pic), pic);
  return pictures_[pic].film;
}

bool Model::source_picture(unsigned pic) const {
  need_role(role_known(pic), pic);
  return pictures_[pic].source;
}

int Model::frame_of(unsigned pic) const {
  need_role(role_known(pic), pic);
  return static_cast<int>(pictures_[pic].frame);
}

int Model::source_before(unsigned pic) const {
  need_role(role_known(pic), pic);
  return pictures_[pic].source_before;
}

bool Model::woven(unsigned pic) const {
  bool weave = false;
  need_role(role_known(pic) && pictures_[pic].source && weave_of(pic, weave), pic);
  return weave;
}

unsigned Model::display_half(unsigned pic) const {
  uint64_t half = 0;
  need_role(role_known(pic) && pictures_[pic].source && half_of(pic, half), pic);
  return static_cast<unsigned>(half);
}

int Model::ero_buffer_index(unsigned pic) const {
  return settings_known(pic) ? pictures_[pic].ero_index : -1;
}

}  // namespace memc
